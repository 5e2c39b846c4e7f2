#!/usr/bin/env python3
"""Expected self-test signatures of every build, from a model of the checker and commit gate.

The model follows the specification's sections "Checker and commit gate" and "Self-test". It
never reads the RTL or its simulation. It writes rtl/sys/cor_selftest_table_pkg.sv, or with
--check compares the file on disk with what it would write.
"""

import argparse
import multiprocessing
import sys
import time
from pathlib import Path

MASK32 = 0xFFFFFFFF
XLEN = 32
MAX_SLOTS = 8
MAX_PAIRS = 4
NUM_FIELDS = 12
SIG_BITS = 32

SEED_BASE = 0x5EEDC0DE
LFSR_TAPS = 0x80200003
MISR_POLY = 0x00400007
GROUP_KEY = 0x3C3CA5A5
SYSTEM_KEY = 0x9E3779B9
GROUP_LANE = 5
SYSTEM_LANE = 6
WORD_KEYS = [0x00000000, 0xF0F00FF0, 0x3355CCAA, 0x0F1E2D3C, 0x5A5AA5A5, 0xC3C33C3C, 0x69699696,
             0x12488421]

# Operation codes, exception causes, roles, modes and withhold causes
OP_NONE, OP_ADD = 0, 1
OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_ECALL, OP_EBREAK, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I, \
    OP_LPSETUP = range(60, 70)
SERIALIZING = {OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I, OP_LPSETUP}
EXC_ILLEGAL, EXC_BREAKPOINT, EXC_ECALL_U, EXC_ECALL_M = 2, 3, 8, 11
EXC_MACHINE_CHECK, EXC_DEVICE_RETRY = 24, 31
MRET_WORD = 0x30200073
IRQ_CAUSE_BASE = 16
CSR_LPSTART0, CSR_LPEND0, CSR_LPCOUNT0 = 0x7C4, 0x7C6, 0x7C8
LOOP_IMM_W = 6
LOOP_SEL_BIT = LOOP_IMM_W
ROLE_IDLE, ROLE_MAIN, ROLE_SHADOW = 0, 1, 2
MODE_OFF, MODE_OPPORTUNISTIC, MODE_MANDATORY = 0, 1, 2
PRIV_U, PRIV_M = 0, 1
WH_NONE, WH_MISMATCH, WH_ECC, WH_CONTROL, WH_RESUME_PC = range(5)

# Pattern classes and their lengths
CLASS_FLIP, CLASS_FLIP_FORCED, CLASS_RESUME_PC, CLASS_VERDICT, CLASS_TRAP, CLASS_IRQ, \
    CLASS_COMMIT, CLASS_FLIP_SET = range(8)

# Fields of the group record and the lane record in CK, most significant first
GROUP_FIELDS = [("bundle_pc", 32), ("first_slot", 3), ("last_slot", 3), ("next_pc", 32),
                ("mode", 2), ("req_pairs", MAX_PAIRS), ("split", 1), ("second", 1),
                ("bundle_end", 1), ("counted", 2), ("count", 64)]
GROUP_W = sum(width for _, width in GROUP_FIELDS)
RECORD_FIELDS = [("valid", 1), ("role", 2), ("slot", 3), ("checked", 1), ("grp", GROUP_W),
                 ("op", 7), ("result", 32), ("rd", 6), ("rd_we", 1), ("acc_result", 64),
                 ("acc", 2), ("acc_we", 1), ("ld_en", 1), ("st_en", 1), ("mem_addr", 32),
                 ("mem_size", 2), ("st_data", 32), ("st_strb", 4), ("br_taken", 1),
                 ("br_target", 32), ("csr_we", 1), ("csr", 12), ("csr_wdata", 32),
                 ("exc_valid", 1), ("exc_cause", 5), ("exc_tval", 32), ("ecc_err", 1),
                 ("ecc_fatal", 1)]
REC_W = sum(width for _, width in RECORD_FIELDS)
REC_WORDS = (REC_W + XLEN - 1) // XLEN
PC_FLIPS = XLEN + 3
NUM_SWEEP = 32
NUM_VERDICT = 3
LOOP_W = 3 * 2 * XLEN
SYSTEM_WORDS = 12
CLASS_LENGTHS = [REC_W, REC_W, PC_FLIPS + NUM_SWEEP, NUM_VERDICT + LOOP_W, 128, 8, 256, REC_W]

# Operations that the commit class places
SPECIAL_OPS = [OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_MRET, OP_WFI, OP_FENCE, OP_FENCE_I, OP_LPSETUP]

# Compared fields of the checker, by mask bit
CHECKED_FIELDS = [
    None,
    ("slot",),
    ("grp",),
    ("result",),
    ("rd", "rd_we"),
    ("acc_result", "acc", "acc_we"),
    ("ld_en", "st_en"),
    ("mem_addr", "mem_size"),
    ("st_data", "st_strb"),
    ("br_taken", "br_target"),
    ("csr_we", "csr", "csr_wdata"),
    ("exc_valid", "exc_cause", "exc_tval"),
]

# Write controls that the gate compares between main and shadow
GATE_FIELDS = ["slot", "op", "rd", "rd_we", "acc", "acc_we", "ld_en", "st_en", "mem_addr",
               "mem_size", "br_taken", "br_target", "csr_we", "csr", "csr_wdata", "exc_valid",
               "exc_cause", "exc_tval", "ecc_fatal"]

# Builds in the order of the table rows: (slots, dedicated)
BUILDS = [(2, False), (4, False), (8, False), (2, True), (4, True)]


def layout(fields):
    """Least significant bit of every field."""
    offsets = {}
    low = sum(width for _, width in fields)
    for name, width in fields:
        low -= width
        offsets[name] = (low, width)
    return offsets


GROUP_LAYOUT = layout(GROUP_FIELDS)
RECORD_LAYOUT = layout(RECORD_FIELDS)


def field_bits(names):
    bits = 0
    for name in names:
        low, width = RECORD_LAYOUT[name]
        bits |= ((1 << width) - 1) << low
    return bits


ROLE_BITS = field_bits(["role"])
LANE_BITS = field_bits(["valid", "slot", "checked"])
PC_BITS = field_bits(["br_target"]) | (((1 << 32) - 1) << (RECORD_LAYOUT["grp"][0] +
                                                          GROUP_LAYOUT["bundle_pc"][0])) \
    | (((1 << 32) - 1) << (RECORD_LAYOUT["grp"][0] + GROUP_LAYOUT["next_pc"][0]))


RECORD_BITS = [None] * REC_W
for _name, (_low, _width) in RECORD_LAYOUT.items():
    for _bit in range(_width):
        RECORD_BITS[_low + _bit] = (_name, _bit)


def rotate_left(value, amount):
    amount %= XLEN
    return ((value << amount) | (value >> (XLEN - amount))) & MASK32 if amount else value


def pattern_word(seed, word, lane):
    return rotate_left(seed, 3 * word + 11 * lane) ^ WORD_KEYS[(word + lane) % 8]


def lfsr_step(seed):
    return ((seed << 1) & MASK32) | (bin(seed & LFSR_TAPS).count("1") & 1)


def spread(seed, lane, width):
    bits = 0
    for word in range(REC_WORDS):
        bits |= pattern_word(seed, word, lane) << (XLEN * word)
    return bits & ((1 << width) - 1)


def unpack(value, fields):
    return {name: (value >> low) & ((1 << width) - 1) for name, (low, width) in fields.items()}


def pack(record, fields):
    value = 0
    for name, (low, _) in fields.items():
        value |= record[name] << low
    return value


def loop_step(bundle_pc, count, start, last):
    """Counted loops, and whether and where the bundle branches back."""
    counted, back, target = 0, False, 0
    for index in range(2):
        if not back and bundle_pc == last[index] and count[index] != 0:
            counted |= 1 << index
            if count[index] != 1:
                back, target = True, start[index]
    return counted, back, target


class Build:
    def __init__(self, slots, dedicated):
        self.slots = slots
        self.dedicated = dedicated
        self.lanes = 2 * slots if dedicated else slots
        self.pairs = self.lanes // 2
        self.mem = 1 if (not dedicated and slots == 2) else 2
        self.write_ports = slots if dedicated else self.lanes
        self.mac = 2 if self.pairs == 1 else 4
        self.offset_bits = (4 * slots - 1).bit_length()

    def mac_lane(self, port):
        return port if port < 2 else self.pairs + port - 2

    # Pattern records

    def pattern(self, kind, pos, seed, pair, base):
        """The parts of a test group that do not depend on the healthy pairs."""
        system = [pattern_word(seed ^ SYSTEM_KEY, word, SYSTEM_LANE) for word in range(SYSTEM_WORDS)]

        # The last tests of the resume PC class take a random bundle PC
        sweep = kind == CLASS_RESUME_PC and pos >= PC_FLIPS
        if sweep:
            base = system[8] & ~((1 << self.offset_bits) - 1)

        # Layout and variant of the test
        trap_class = kind == CLASS_TRAP
        commit_class = kind == CLASS_COMMIT
        unpaired = not self.dedicated and (trap_class or commit_class) and pos & 1
        focus = commit_class and (pos >> 1) & 1
        same_dest = commit_class and not (pos >> 1) & 1 and (pos >> 2) & 1
        collide = unpaired and commit_class and not (pos >> 1) & 1 and (pos >> 6) & 3 == 3
        trap_kind = (pos >> 1) & 7
        extra_traps = trap_class and (pos >> 5) & 1
        owner_mask = self.lanes - 1
        slot_key = system[10] & owner_mask
        slot_turn = (system[11] >> 8) & owner_mask
        focus_owner = ((pos >> 3) & 7) & owner_mask if unpaired else ((pos >> 3) & 7) % self.pairs
        collide_first = system[11] & 7 & owner_mask
        collide_step = (system[11] >> 3) & 7 & owner_mask
        collide_second = collide_first ^ (collide_step or 1)
        trap_owner = pair + (self.pairs if unpaired and (pos >> 4) & 1 else 0)
        loop_flip = kind == CLASS_VERDICT and pos >= NUM_VERDICT
        loop_bit = (pos - NUM_VERDICT) & 0xFF
        hit_loop = (loop_bit >> 5) & 1

        # Loop registers, trap targets and privilege driven into the gate. A loop register flip
        # ends the bundle on the loop of the flipped bit and keeps the other loop elsewhere.
        count, start, last = [], [], []
        for index in range(2):
            select = (system[4] >> (2 * index)) & 3
            count.append([0, 1, system[index] & 0xF, system[index]][select])
            start.append((base + system[2 + index]) & MASK32)
            if (system[4] >> (4 + index)) & 1:
                last.append(base)
            else:
                turned = ((system[2 + index] & 0xFFFF) << 16) | (system[2 + index] >> 16)
                last.append((base + turned) & MASK32)
            if loop_flip:
                if index == hit_loop:
                    count[index] = system[index] | 2
                    last[index] = base
                else:
                    last[index] = (base + (system[2 + index] | 1)) & MASK32
        registers = (count[0] | count[1] << 32 | last[0] << 64 | last[1] << 96 | start[0] << 128
                     | start[1] << 160)
        if loop_flip:
            registers ^= 1 << loop_bit
        flip_class = kind in (CLASS_FLIP, CLASS_FLIP_FORCED, CLASS_FLIP_SET)
        drive = {
            "mtvec": (base + system[5]) & MASK32,
            "mepc": (base + (((system[5] & 0xFFFF) << 16) | (system[4] >> 16))) & MASK32,
            "priv": PRIV_M if (system[4] >> 8) & 1 and not (trap_class and trap_kind == 3)
            else PRIV_U,
            "loop_count": [(registers >> shift) & MASK32 for shift in (0, 32)],
            "loop_last": [(registers >> shift) & MASK32 for shift in (64, 96)],
            "loop_start": [(registers >> shift) & MASK32 for shift in (128, 160)],
            "forced": kind in (CLASS_FLIP_FORCED, CLASS_FLIP_SET),
            "compared_flip": (1 << pair) if kind == CLASS_VERDICT and pos == 0 else 0,
            "mismatch_set": (1 << pair) if kind == CLASS_VERDICT and pos == 1 else 0,
            "ck_fail_flip": kind == CLASS_VERDICT and pos == 2,
            "irq_valid": kind == CLASS_IRQ,
            "irq_source": (seed >> 10) & 0x3F,
            "irq_hold": kind == CLASS_IRQ and pos & 1,
        }
        pc_flip = (kind == CLASS_RESUME_PC and not sweep) or (flip_class and (PC_BITS >> pos) & 1)

        # Rising slots, with gaps where the bundle has slots to spare
        place, gap = [], 0
        for p in range(self.pairs):
            if (system[7] >> p) & 1 and gap < self.slots - self.pairs:
                gap += 1
            place.append(p + gap)

        # Group fields other than the required pairs, from the loop registers before the flip
        group = unpack(spread(seed ^ GROUP_KEY, GROUP_LANE, GROUP_W), GROUP_LAYOUT)
        group["bundle_pc"] = base
        group["first_slot"] = 0
        group["last_slot"] = max(group["last_slot"], place[-1])
        if unpaired:
            group["last_slot"] = self.slots - 1
            group["mode"] = MODE_OFF
        group["last_slot"] = min(group["last_slot"], self.slots - 1)
        if loop_flip:
            group["bundle_end"] = 1
        if self.dedicated:
            group["mode"] = MODE_MANDATORY
        counted, back, target = loop_step(base, count, start, last)
        group["count"] = count[0] | (count[1] << 32)
        group["counted"] = counted
        if group["bundle_end"]:
            group["next_pc"] = target if back else (base + 4 * self.slots) & MASK32
        else:
            group["next_pc"] = (base + group["next_pc"]) & MASK32
        if kind == CLASS_RESUME_PC and not sweep:
            group["bundle_end"] = 0
            joined = ((group["bundle_pc"] << 3) | group["first_slot"]) ^ (1 << pos)
            group["bundle_pc"], group["first_slot"] = joined >> 3, joined & 7

        # Records of the pairs, or of every lane in the unpaired layout
        branch_target = (base + system[6]) & MASK32
        owner_slot = [(((o ^ slot_key) + slot_turn) & owner_mask) if unpaired
                      else place[o % self.pairs] for o in range(self.lanes)]
        if collide:
            owner_slot[collide_second] = owner_slot[collide_first]
        records = []
        for o in range(self.lanes):
            record = unpack(spread(seed, o, REC_W), RECORD_LAYOUT)
            record["valid"] = 1
            if record["op"] == OP_NONE:
                record["op"] = OP_ADD
            own_target = record["br_target"]
            record["br_target"] = branch_target
            record["exc_valid"] = 0
            record["ecc_err"] = 0
            record["ecc_fatal"] = 0
            special = (system[9] >> (4 * (o % 8))) & 0xF
            if commit_class and not focus and not special & 8:
                record["op"] = SPECIAL_OPS[special & 7]
            if focus:
                chosen = int(o == focus_owner)
                record["csr_we"] = record["br_taken"] = record["ld_en"] = chosen
                if chosen:
                    record["br_target"] = (base + own_target) & MASK32
                    if (pos >> 2) & 1:
                        record["op"] = OP_LPSETUP
            if trap_class and o == trap_owner:
                if trap_kind == 1:
                    record["exc_valid"], record["exc_cause"] = 1, EXC_ECALL_M
                elif trap_kind == 2:
                    record["exc_valid"], record["exc_cause"] = 1, EXC_DEVICE_RETRY
                elif trap_kind == 3:
                    record["op"] = OP_MRET
                elif trap_kind == 4:
                    record["ecc_fatal"] = 1
                else:
                    record["exc_valid"] = 1
            records.append(record)
        for o, record in enumerate(records):
            if extra_traps and (system[10] >> (8 + o % 8)) & 1 \
                    and owner_slot[o] > owner_slot[trap_owner]:
                record["exc_valid"] = 1
            if same_dest:
                record["rd"] = records[0]["rd"]
                record["acc"] = records[0]["acc"]
        flip = (pair, pos, kind) if flip_class else None
        return {"drive": drive, "pc_flip": pc_flip, "group": group, "records": records,
                "flip": flip, "pair": pair, "owner_slot": owner_slot, "unpaired": unpaired,
                "base": base, "place": place, "loop_flip": loop_flip, "registers": registers,
                "collide": (collide_first, collide_second) if collide else None}

    def test_group(self, raw, active):
        """Lane records of the test group for the given healthy pairs."""
        group = dict(raw["group"])
        if group["mode"] == MODE_OFF:
            group["req_pairs"] = 0
        elif group["mode"] == MODE_MANDATORY:
            group["req_pairs"] = active
        else:
            group["req_pairs"] &= active
        group_value = pack(group, GROUP_LAYOUT)
        unpaired = raw["unpaired"]
        records, owner_slot = raw["records"], raw["owner_slot"]

        # The bit under test in every lane, for the classes with the verdict forced clean
        every_set = every_clear = 0
        if raw["flip"] is not None and not (ROLE_BITS | LANE_BITS) >> raw["flip"][1] & 1:
            _, pos, kind = raw["flip"]
            every_set = (1 << pos) if kind == CLASS_FLIP_FORCED else 0
            every_clear = (1 << pos) if kind == CLASS_FLIP_SET else 0

        lanes = [None] * self.lanes
        for p in range(self.pairs):
            is_active = (active >> p) & 1
            values = []
            for lane, owner, role in ((p, p, ROLE_MAIN),
                                      (p + self.pairs, p + self.pairs if unpaired else p,
                                       ROLE_MAIN if unpaired else ROLE_SHADOW)):
                record = dict(records[owner])
                record["grp"] = group_value
                record["slot"] = owner_slot[owner] if is_active else 0
                record["checked"] = int(is_active and not unpaired)
                record["role"] = role if is_active else ROLE_IDLE
                values.append((pack(record, RECORD_LAYOUT) | every_set) & ~every_clear)

            # Set the chosen bit in one lane and clear it in the other, or flip a role bit
            if raw["flip"] is not None and raw["flip"][0] == p:
                _, pos, kind = raw["flip"]
                bit = 1 << pos
                if ROLE_BITS & bit:
                    values[1 if kind == CLASS_FLIP_FORCED else 0] ^= bit
                elif kind == CLASS_FLIP_FORCED:
                    values[0] &= ~bit
                    values[1] |= bit
                else:
                    values[0] |= bit
                    values[1] &= ~bit
            for lane, value in zip((p, p + self.pairs), values):
                record = unpack(value, RECORD_LAYOUT)
                record["grp_value"] = record["grp"]
                record["grp"] = unpack(record["grp"], GROUP_LAYOUT)
                lanes[lane] = record
        return lanes

    # Checker

    def checker(self, lanes):
        compared = mismatch = 0
        masks = []
        fail = False
        for p in range(self.pairs):
            main, shadow = lanes[p], lanes[p + self.pairs]
            formed = (main["valid"] and shadow["valid"] and main["role"] == ROLE_MAIN
                      and shadow["role"] == ROLE_SHADOW)
            claimed = (main["valid"] and main["checked"]) or (shadow["valid"] and shadow["checked"])
            mask = 0
            if formed or claimed:
                compared |= 1 << p
                if not formed or not main["checked"] or not shadow["checked"] \
                        or main["op"] != shadow["op"]:
                    mask |= 1
                for bit, names in enumerate(CHECKED_FIELDS):
                    if names is None:
                        continue
                    key = [("grp_value" if name == "grp" else name) for name in names]
                    if any(main[name] != shadow[name] for name in key):
                        mask |= 1 << bit
            masks.append(mask)
            if mask:
                mismatch |= 1 << p
                fail = True
        for lane in lanes:
            if lane["valid"] and lane["role"] != ROLE_IDLE and (lane["ecc_err"] or lane["ecc_fatal"]):
                fail = True
        return compared, mismatch, masks, fail

    # Commit gate

    def gate(self, lanes, compared, mismatch, ck_fail, drive, base):
        pairs, slots = self.pairs, self.slots
        arch_pc = base
        grp = lanes[0]["grp"]
        valid = [lane["valid"] for lane in lanes]
        main = [lane["valid"] and lane["role"] == ROLE_MAIN and index < self.write_ports
                for index, lane in enumerate(lanes)]
        busy = [lane["valid"] and lane["role"] != ROLE_IDLE for lane in lanes]
        group_valid = any(valid)

        # Copies of the group fields and the write controls
        valid_differs = group_valid and not all(valid)
        grp_differs = any(lane["grp_value"] != lanes[0]["grp_value"] for lane in lanes[1:])
        pair_differs = False
        for p in range(pairs):
            m, s = lanes[p], lanes[p + pairs]
            formed = (m["valid"] and s["valid"] and m["role"] == ROLE_MAIN
                      and s["role"] == ROLE_SHADOW and m["checked"] and s["checked"])
            claimed = ((m["valid"] and m["checked"]) or (s["valid"] and s["checked"])
                       or (m["valid"] and s["valid"] and m["role"] == ROLE_MAIN
                           and s["role"] == ROLE_SHADOW))
            is_compared = bool((compared >> p) & 1)
            differs = bool(claimed) != is_compared
            if is_compared:
                differs = differs or not formed or any(m[name] != s[name] for name in GATE_FIELDS)
            pair_differs = pair_differs or differs

        ecc_err_any = any(busy[l] and lanes[l]["ecc_err"] for l in range(self.lanes))
        ecc_flag_any = any(busy[l] and (lanes[l]["ecc_err"] or lanes[l]["ecc_fatal"])
                           for l in range(self.lanes))
        verdict_differs = bool(ck_fail) != (group_valid and (mismatch != 0 or ecc_flag_any))

        req_main = lanes[0]["grp"]["req_pairs"]
        req_shadow = lanes[pairs]["grp"]["req_pairs"]
        steer_differs = req_main != req_shadow or lanes[0]["grp"]["mode"] != lanes[pairs]["grp"]["mode"]
        pair_unchecked = ((req_main | req_shadow) & ~compared) != 0

        checks_all = self.dedicated or grp["mode"] == MODE_MANDATORY
        stray = False
        owner = [lane["valid"] and lane["role"] == ROLE_MAIN for lane in lanes]
        for l, lane in enumerate(lanes):
            pair = l if l < pairs else l - pairs
            if busy[l] and checks_all and not (grp["req_pairs"] >> pair) & 1:
                stray = True
            if owner[l] and (lane["slot"] < grp["first_slot"] or lane["slot"] > grp["last_slot"]):
                stray = True
            if owner[l] and lane["op"] == OP_NONE and not lane["exc_valid"]:
                stray = True
        for l in range(self.lanes):
            for o in range(l + 1, self.lanes):
                if owner[l] and owner[o] and lanes[l]["slot"] == lanes[o]["slot"]:
                    stray = True

        count = drive["loop_count"]
        counted, back, target = loop_step(grp["bundle_pc"], count, drive["loop_start"],
                                          drive["loop_last"])
        loop_next = target if back else (grp["bundle_pc"] + 4 * slots) & MASK32
        loop_differs = grp["count"] != (count[0] | (count[1] << 32)) or (
            grp["bundle_end"] and (grp["counted"] != counted or grp["next_pc"] != loop_next))

        control_differs = (valid_differs or grp_differs or pair_differs or verdict_differs
                           or steer_differs or pair_unchecked or stray or loop_differs)
        offset_mask = (1 << self.offset_bits) - 1
        pc_match = ((grp["bundle_pc"] & offset_mask) == 0
                    and grp["bundle_pc"] >> self.offset_bits == arch_pc >> self.offset_bits
                    and grp["first_slot"] == (arch_pc & offset_mask) >> 2 and arch_pc & 3 == 0)

        # Verdict
        withhold, cause = False, WH_NONE
        if group_valid:
            if mismatch:
                withhold, cause = True, WH_MISMATCH
            elif ecc_err_any:
                withhold, cause = True, WH_ECC
            elif control_differs:
                withhold, cause = True, WH_CONTROL
            elif not pc_match:
                withhold, cause = True, WH_RESUME_PC

        at_boundary = arch_pc & offset_mask == 0
        irq_take = (group_valid and not withhold and at_boundary and drive["irq_valid"]
                    and not drive["irq_hold"])
        irq_vector = ((((drive["mtvec"] >> self.offset_bits) + drive["irq_source"])
                       << self.offset_bits) & MASK32)
        commit = group_valid and not withhold and not irq_take

        # Exceptions and the first slot that stops the group
        priv_user = drive["priv"] == PRIV_U
        exc = [main[l] and (lanes[l]["exc_valid"] or (lanes[l]["op"] == OP_MRET and priv_user))
               for l in range(self.lanes)]
        slot_exc = slot_fatal = slot_retry = 0
        for l, lane in enumerate(lanes):
            if exc[l]:
                slot_exc |= 1 << lane["slot"]
                if lane["exc_valid"] and lane["exc_cause"] == EXC_DEVICE_RETRY:
                    slot_retry |= 1 << lane["slot"]
            if busy[l] and lane["ecc_fatal"]:
                slot_fatal |= 1 << lane["slot"]
        slot_stop = slot_exc | slot_fatal
        trap_slot = slot_stop & -slot_stop
        device_retry = commit and (trap_slot & slot_retry & ~slot_fatal) != 0
        trap = commit and slot_stop != 0 and not device_retry
        fatal_trap = trap and (trap_slot & slot_fatal) != 0
        trap_offset = trap_slot.bit_length() - 1 if 0 < trap_slot < (1 << slots) else 0

        def clear(slot):
            return slot_stop & ((2 << slot) - 1) == 0

        keep = [main[l] and clear(lane["slot"]) for l, lane in enumerate(lanes)]
        lane_commit = [commit and keep[l] for l in range(self.lanes)]
        lane_trap = [exc[l] and (trap_slot >> lane["slot"]) & 1 for l, lane in enumerate(lanes)]

        trap_cause = trap_tval = 0
        if fatal_trap:
            trap_cause = EXC_MACHINE_CHECK
        else:
            for l, lane in enumerate(lanes):
                if lane_trap[l] and not lane["exc_valid"]:
                    trap_cause |= EXC_ILLEGAL
                    trap_tval |= MRET_WORD
                elif lane_trap[l] and lane["exc_cause"] == EXC_ECALL_M and priv_user:
                    trap_cause |= EXC_ECALL_U
                elif lane_trap[l]:
                    trap_cause |= lane["exc_cause"]
                    trap_tval |= lane["exc_tval"]
        trap_epc = (((grp["bundle_pc"] >> self.offset_bits) << self.offset_bits)
                    | (trap_offset << 2))

        # Committed return, serialization and branch
        mret = serialize = branch = fence_i = False
        branch_target = 0
        for l, lane in enumerate(lanes):
            if lane_commit[l]:
                mret = mret or lane["op"] == OP_MRET
                serialize = serialize or lane["op"] in SERIALIZING
                fence_i = fence_i or lane["op"] == OP_FENCE_I
                if lane["br_taken"]:
                    branch = True
                    branch_target |= lane["br_target"]

        # A loop setup or loop CSR write in the group takes effect before the bundle's
        # count-down ("Hardware loops"); the gate gives this next PC for every group it keeps
        bundle_bytes = 4 * slots
        after_count = list(count)
        after_start = list(drive["loop_start"])
        after_last = list(drive["loop_last"])
        loop_written = False
        count_written = 0
        for l, lane in enumerate(lanes):
            if keep[l] and lane["op"] == OP_LPSETUP:
                sel = (lane["csr"] >> LOOP_SEL_BIT) & 1
                imm = lane["csr"] & ((1 << LOOP_IMM_W) - 1)
                loop_written = True
                after_start[sel] = (grp["bundle_pc"] + bundle_bytes) & MASK32
                after_last[sel] = (grp["bundle_pc"] + bundle_bytes
                                   + (imm << (bundle_bytes.bit_length() - 1))) & MASK32
                after_count[sel] = lane["csr_wdata"]
            elif keep[l] and lane["csr_we"]:
                sel = lane["csr"] & 1
                if lane["csr"] in (CSR_LPSTART0, CSR_LPSTART0 + 1):
                    loop_written = True
                    after_start[sel] = lane["csr_wdata"] & ~3 & MASK32
                elif lane["csr"] in (CSR_LPEND0, CSR_LPEND0 + 1):
                    loop_written = True
                    after_last[sel] = lane["csr_wdata"] & ~3 & MASK32
                elif lane["csr"] in (CSR_LPCOUNT0, CSR_LPCOUNT0 + 1):
                    loop_written = True
                    count_written |= 1 << sel
                    after_count[sel] = lane["csr_wdata"]
        after_counted, after_back, after_target = loop_step(grp["bundle_pc"], after_count,
                                                            after_start, after_last)
        after_next = after_target if after_back else (grp["bundle_pc"] + bundle_bytes) & MASK32

        if irq_take:
            next_pc = irq_vector
        elif trap:
            next_pc = drive["mtvec"]
        elif device_retry:
            next_pc = trap_epc
        elif mret:
            next_pc = drive["mepc"]
        elif branch:
            next_pc = branch_target
        elif grp["bundle_end"] and loop_written:
            next_pc = after_next
        else:
            next_pc = grp["next_pc"]

        # CSR write and loop setup, the last lane winning
        csr_waddr = csr_wdata = 0
        loop_setup = False
        loop_field = loop_count = 0
        for l, lane in enumerate(lanes):
            if lane_commit[l] and lane["csr_we"] and lane["op"] != OP_LPSETUP:
                csr_waddr, csr_wdata = lane["csr"], lane["csr_wdata"]
            if lane_commit[l] and lane["op"] == OP_LPSETUP:
                loop_setup = True
                loop_field, loop_count = lane["csr"], lane["csr_wdata"]

        count_down = (commit and grp["bundle_end"] and not trap and not branch and not mret
                      and not device_retry)
        loop_counted = after_counted & ~count_written if count_down else 0
        if count_down and count_written & after_counted:
            csr_wdata = (csr_wdata - 1) & MASK32

        # Write ports armed before the commit decision, a higher slot taking a shared register
        gpr_armed = acc_armed = 0
        for w in range(self.write_ports):
            lane = lanes[w]
            taken = any(v != w and keep[v] and lanes[v]["rd_we"] and lanes[v]["rd"] == lane["rd"]
                        and lanes[v]["slot"] > lane["slot"] for v in range(self.write_ports))
            if keep[w] and lane["rd_we"] and not taken:
                gpr_armed |= 1 << w
        for k in range(self.mac):
            own = lanes[self.mac_lane(k)]
            taken = any(j != k and keep[self.mac_lane(j)] and lanes[self.mac_lane(j)]["acc_we"]
                        and lanes[self.mac_lane(j)]["acc"] == own["acc"]
                        and lanes[self.mac_lane(j)]["slot"] > own["slot"] for j in range(self.mac))
            if keep[self.mac_lane(k)] and own["acc_we"] and not taken:
                acc_armed |= 1 << k
        bundle_end = grp["bundle_end"]
        slot_valid = slot_load = 0
        for l, lane in enumerate(lanes):
            if lane_commit[l]:
                slot_valid |= 1 << lane["slot"]
                slot_load = (slot_load & ~(1 << lane["slot"])) | (lane["ld_en"] << lane["slot"])
        return {
            "commit_pc": grp["bundle_pc"] if commit else 0,
            "slot_valid": slot_valid,
            "slot_load": slot_load,
            "gpr_armed": gpr_armed,
            "acc_armed": acc_armed,
            "withhold": withhold,
            "cause": cause,
            "commit": commit,
            "trap": trap or irq_take,
            "fatal": fatal_trap,
            "irq_take": irq_take,
            "trap_cause": ((1 << 31) | (IRQ_CAUSE_BASE + drive["irq_source"])) if irq_take
            else trap_cause,
            "trap_epc": arch_pc if irq_take else trap_epc,
            "trap_tval": 0 if irq_take else trap_tval,
            "csr_waddr": csr_waddr,
            "csr_wdata": csr_wdata,
            "mret": mret,
            "serialize": serialize or device_retry,
            "fence_i": fence_i,
            "instret": sum(1 for value in lane_commit if value),
            "loop_setup": loop_setup,
            "loop_field": loop_field,
            "loop_count": loop_count,
            "loop_counted": loop_counted,
            "bundle_done": (commit and ((bundle_end and not device_retry) or trap)) or irq_take,
            "withhold_fast": withhold and ck_fail,
            "gpr_en": gpr_armed if commit else 0,
            "acc_en": acc_armed if commit else 0,
            "store": sum(1 << m for m in range(self.mem) if lane_commit[m] and lanes[m]["st_en"]),
            "csr_we": any(lane_commit[l] and lane["csr_we"] and lane["op"] != OP_LPSETUP
                          for l, lane in enumerate(lanes)),
            "btb_valid": commit and bundle_end and not trap and not device_retry,
            "btb_pc": grp["bundle_pc"],
            "btb_taken": branch,
            "btb_target": branch_target,
            "next_pc": next_pc,
        }

    # One test and the signature word it adds

    def observe(self, raw, active, resume_pc):
        result = self.outcome(raw, active, resume_pc)
        return result["folded"], result["out"]

    def outcome(self, raw, active, resume_pc):
        """Records, checker verdict, gate outputs and the observed words of one test."""
        lanes = self.test_group(raw, active)
        base = raw["base"]
        drive = raw["drive"]
        compared, mismatch, masks, ck_fail = self.checker(lanes)
        verdict = {"compared": compared, "mismatch": mismatch, "ck_fail": ck_fail}
        compared ^= drive["compared_flip"]
        if drive["forced"]:
            mismatch, ck_fail = 0, False
        else:
            mismatch |= drive["mismatch_set"]
            ck_fail = bool(ck_fail) != bool(drive["ck_fail_flip"])
        out = self.gate(lanes, compared, mismatch, ck_fail, drive, resume_pc)

        pcs = {name: out[name] for name in ("trap_epc", "btb_pc", "next_pc", "btb_target",
                                             "commit_pc")}
        relative = {name: (out[name] - base) & MASK32 for name in ("trap_epc", "btb_pc", "next_pc")}
        relative["btb_target"] = ((out["btb_target"] - base) & MASK32 if out["btb_taken"]
                                  else out["btb_target"])
        relative["commit_pc"] = ((out["commit_pc"] - base) & MASK32 if out["commit"]
                                 else out["commit_pc"])
        if raw["pc_flip"]:
            relative = {name: 0 for name in relative}
        flags = (int(out["btb_taken"]) | int(out["btb_valid"]) << 1 | int(out["mret"]) << 2
                 | int(out["serialize"]) << 3 | int(out["fence_i"]) << 4
                 | int(out["bundle_done"]) << 5 | int(out["withhold_fast"]) << 6
                 | int(out["loop_setup"]) << 9 | int(out["commit"]) << 12)
        mask = 0
        for p, value in enumerate(masks):
            mask |= value << (NUM_FIELDS * p)
        def words_of(pc):
            return [
                out["trap_cause"],
                pc["trap_epc"],
                out["trap_tval"],
                out["csr_wdata"],
                pc["btb_pc"],
                pc["btb_target"],
                pc["next_pc"],
                out["loop_count"],
                (out["csr_waddr"] << 20) | (out["loop_field"] << 8) | (out["instret"] << 4)
                | out["loop_counted"],
                ((mask & 0xFFFF) << 16) | flags,
                mask >> 16,
                pc["commit_pc"],
                (out["acc_armed"] << 24) | (out["gpr_armed"] << 16) | (out["slot_load"] << 8)
                | out["slot_valid"],
            ]

        folded = 0
        for index, word in enumerate(words_of(relative)):
            folded ^= rotate_left(word, 5 * index)
        observed = 0
        for index, word in enumerate(words_of(pcs)):
            observed |= word << (XLEN * index)
        return {"lanes": lanes, "verdict": verdict, "out": out, "folded": folded,
                "observed": observed}

    def sequences(self, pair, masks, base):
        """Signatures of the sequence of a pair, one for each set of healthy pairs."""
        seed = SEED_BASE ^ (pair << 24)
        signatures = dict.fromkeys(masks, 0)
        for kind, length in enumerate(CLASS_LENGTHS):
            for pos in range(length):
                raw = self.pattern(kind, pos, seed, pair, base)
                for active in masks:
                    folded, _ = self.observe(raw, active, base)
                    signature = signatures[active]
                    feedback = MISR_POLY if signature >> 31 else 0
                    signatures[active] = ((signature << 1) & MASK32) ^ feedback ^ folded
                seed = lfsr_step(seed)
        return signatures


# Vectors for the block testbench: the pattern's records, compacted, and gate inputs, the
# expected capture, and the observed outputs with the signature after each test

CAPTURE_FIELDS = [("gpr_we", 8), ("acc_we", 4), ("store", 2), ("csr_we", 1), ("cause", 3),
                  ("withhold", 1), ("commit", 1), ("trap", 1), ("fatal", 1), ("irq_take", 1),
                  ("data_ok", 1), ("mismatch", 4), ("ck_fail", 1)]
VECTOR_BUILDS = {"p8": 2, "d4": 4, "p2": 0}
VECTOR_FIELDS = {"role", "valid", "checked", "ecc_err", "ecc_fatal", "exc_valid"}
VECTOR_HEADER = ("# Generated by dv/unit/selftest/gen_signatures.py --vectors from its own model. "
                 "Do not edit: run the script again.")


def misr(signature, word):
    feedback = MISR_POLY if signature >> 31 else 0
    return ((signature << 1) & MASK32) ^ feedback ^ word


def vector_runs(build):
    """Pair under test, healthy pairs and resume bundle PC of every run."""
    every = (1 << build.pairs) - 1
    runs = [(0, every, 0x0000_1000)]
    if build.pairs > 1:
        last = build.pairs - 1
        runs.append((last, every & ~(1 << (last - 1)), 0x0003_ffe0 & ~(4 * build.slots - 1)))
    return runs


def vector_chosen(kind, pos):
    if kind in (CLASS_FLIP, CLASS_FLIP_FORCED, CLASS_FLIP_SET):
        return pos % 9 == 0 or RECORD_BITS[pos][0] in VECTOR_FIELDS
    if kind == CLASS_VERDICT:
        return pos < NUM_VERDICT or pos % 2 == 0
    if kind in (CLASS_TRAP, CLASS_COMMIT):
        return pos % 3 == 0 or (pos >> 6) & 3 == 3 and pos % 4 == 1
    return True


def vector_lines(name):
    build = Build(*BUILDS[VECTOR_BUILDS[name]])
    lines = [VECTOR_HEADER]
    for pair, active, base in vector_runs(build):
        lines.append("run %d %x %08x" % (pair, active, base))
        seed = SEED_BASE ^ (pair << 24)
        signature = 0
        for kind, length in enumerate(CLASS_LENGTHS):
            for pos in range(length):
                if vector_chosen(kind, pos):
                    raw = build.pattern(kind, pos, seed, pair, base)
                    result = build.outcome(raw, active, base)
                    out, verdict, drive = result["out"], result["verdict"], raw["drive"]
                    signature = misr(signature, result["folded"])

                    # Compact the records word by word, lane 0 first
                    records = 0
                    for record in result["lanes"]:
                        packed = pack(dict(record, grp=record["grp_value"]), RECORD_LAYOUT)
                        for word in range(REC_WORDS):
                            records = misr(records, (packed >> (XLEN * word)) & MASK32)
                    capture = {"gpr_we": out["gpr_en"], "acc_we": out["acc_en"],
                               "store": out["store"], "csr_we": int(out["csr_we"]),
                               "cause": out["cause"], "withhold": int(out["withhold"]),
                               "commit": int(out["commit"]), "trap": int(out["trap"]),
                               "fatal": int(out["fatal"]), "irq_take": int(out["irq_take"]),
                               "data_ok": 1, "mismatch": verdict["mismatch"],
                               "ck_fail": int(bool(verdict["ck_fail"]))}
                    packed_capture, low = 0, 0
                    for field, width in CAPTURE_FIELDS:
                        packed_capture |= capture[field] << low
                        low += width
                    stray = any((active >> p) & 1 and raw["place"][p] < raw["group"]["first_slot"]
                                for p in range(build.pairs))
                    if raw["collide"] is not None:
                        stray = stray or all((active >> (lane % build.pairs)) & 1
                                             for lane in raw["collide"])
                    lines.append(" ".join([
                        "v %d %d %08x %08x %08x %x" % (kind, pos, seed, records, raw["base"],
                                                       1 << pair),
                        "%d %d %d %d" % (drive["forced"], stray, raw["pc_flip"], raw["loop_flip"]),
                        "%x %x %d %d %x %d %d" % (drive["compared_flip"], drive["mismatch_set"],
                                                  drive["ck_fail_flip"], drive["irq_valid"],
                                                  drive["irq_source"], drive["irq_hold"],
                                                  drive["priv"]),
                        "%08x %08x %x" % (drive["mtvec"], drive["mepc"], raw["registers"]),
                        "%08x %x %08x" % (packed_capture, result["observed"], signature),
                    ]))
                seed = lfsr_step(seed)
    return lines


def vectors(folder, check, log):
    """Write the vectors of every build, or compare them with the committed files."""
    stale = []
    for name in VECTOR_BUILDS:
        text = "\n".join(vector_lines(name)) + "\n"
        path = folder / ("vectors_%s.txt" % name)
        count = text.count("\nv ")
        if check:
            if not path.exists() or path.read_text() != text:
                stale.append(str(path))
            else:
                log("%s matches the model, %d vectors" % (path, count))
        else:
            folder.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
            log("wrote %s, %d vectors" % (path, count))
    if stale:
        sys.exit("signatures: %s differ from the model, run %s --vectors %s" %
                 (", ".join(stale), sys.argv[0], folder))


def pair_signatures(job):
    index, pair, base = job
    build = Build(*BUILDS[index])
    masks = [active for active in range(1 << build.pairs) if (active >> pair) & 1]
    return index, pair, build.sequences(pair, masks, base)


def table(base, jobs, log):
    """Signature of every build, pair under test and set of healthy pairs."""
    work = [(index, pair, base) for index, (slots, dedicated) in enumerate(BUILDS)
            for pair in range(Build(slots, dedicated).pairs)]
    rows = [[[0] * (1 << MAX_PAIRS) for _ in range(MAX_PAIRS)] for _ in BUILDS]
    with multiprocessing.Pool(jobs) as pool:
        for index, pair, signatures in pool.imap_unordered(pair_signatures, work):
            slots, dedicated = BUILDS[index]
            log("%s %d slots, pair %d: %d sequences" % ("dedicated" if dedicated else "paired",
                                                       slots, pair, len(signatures)))
            for active, signature in signatures.items():
                rows[index][pair][active] = signature
    return rows


def render(rows):
    lines = [
        "// Checker self-test signature table",
        "",
        "// Generated by dv/unit/selftest/gen_signatures.py from its own model of the checker and",
        "// the commit gate. Do not edit: run the script again.",
        "package cor_selftest_table_pkg;",
        "",
        "  // Rows: paired 2, 4 and 8 slots, dedicated 2 and 4 slots. Then the pair under test,",
        "  // then the healthy pairs as a vector.",
        "  localparam logic [31:0] SIGNATURES[5][4][16] = '{",
    ]
    for index, row in enumerate(rows):
        slots, dedicated = BUILDS[index]
        lines.append("      // %s, %d slots" % ("dedicated" if dedicated else "paired", slots))
        lines.append("      '{")
        for pair, values in enumerate(row):
            lines.append("          '{")
            for position, value in enumerate(values):
                lines.append("              32'h%04x_%04x%s" % (value >> 16, value & 0xFFFF,
                                                         "," if position < len(values) - 1 else ""))
            lines.append("          }%s" % ("," if pair < len(row) - 1 else ""))
        lines.append("      }%s" % ("," if index < len(rows) - 1 else ""))
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="rtl/sys/cor_selftest_table_pkg.sv")
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed table instead of writing it")
    parser.add_argument("--base", type=lambda text: int(text, 0), default=None,
                        help="also compute every signature at this bundle PC and require the same")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--vectors", default=None,
                        help="write or check the block testbench's vectors in this folder instead")
    args = parser.parse_args()

    def log(message):
        print("signatures: " + message, flush=True)

    if args.vectors:
        vectors(Path(args.vectors), args.check, log)
        return 0

    began = time.time()
    rows = table(0x0000_1000, args.jobs, log)
    if args.base is not None:
        if table(args.base, args.jobs, lambda message: None) != rows:
            sys.exit("signatures: a signature depends on the bundle PC")
        log("the signatures do not depend on the bundle PC")
    log("model run in %.0f s" % (time.time() - began))
    text = render(rows)
    out = Path(args.out)
    if args.check:
        if not out.exists():
            sys.exit("signatures: %s missing" % out)
        if out.read_text() != text:
            sys.exit("signatures: %s differs from the model, run %s" % (out, sys.argv[0]))
        log("%s matches the model" % out)
        return 0
    out.write_text(text)
    log("wrote %s" % out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
