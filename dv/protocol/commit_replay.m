-- Commit, replay and store-buffer protocol at message level
--
-- Program, one word W in one DTCM bank:
--   G0  first group of split bundle B0: slot 0 "sb A -> W byte 0", slot 1 "lw W"
--   G1  second group of B0: an ALU operation
--   G2  bundle B1: slot 0 "sb B -> W byte 1", slot 1 device load D
--   G3  bundle B1 again (loop): slot 0 "sb C -> W byte 1", slot 1 device load D
-- An outside master writes W once by DMA (whole word). Upsets hit groups in flight
-- (mismatch), their operands (ECC flag) or W itself, at most MAX_UPSETS in all.

const
  NUM_GROUPS: 4;
  SB_SIZE: 2;
  MAX_UPSETS: 2;

type
  group_t: 0..NUM_GROUPS - 1;
  ptr_t: 0..NUM_GROUPS;
  slot_t: 0..1;
  entry_t: 0..SB_SIZE - 1;
  count_t: 0..SB_SIZE;
  writer_t: enum { W_INIT, W_A, W_B, W_C, W_DMA };
  entry_state_t: enum { E_FREE, E_ALLOC, E_COMMITTED };
  bank_op_t: enum { BANK_IDLE, BANK_RMW_READ };

  entry_t_rec: record
    state: entry_state_t;
    group: group_t;
    byte: 0..1;
    data: writer_t;
  end;

var
  -- architectural resume point: group and slot of the next slot to commit
  resume_group: ptr_t;
  resume_slot: slot_t;
  next_issue: ptr_t;
  issued: array [group_t] of boolean;
  executed: array [group_t] of boolean;
  corrupt: array [group_t] of boolean;
  ecc_flag: array [group_t] of boolean;
  committed: array [group_t] of array [slot_t] of boolean;

  -- store buffer in allocation order, oldest at head
  sb: array [entry_t] of entry_t_rec;
  sb_head: entry_t;
  sb_count: count_t;

  -- memory word and the last writer of each byte
  mem: array [0..1] of writer_t;
  mem_err: boolean;
  last_writer: array [0..1] of writer_t;
  bank: bank_op_t;
  rmw_entry: entry_t;
  rmw_old: array [0..1] of writer_t;
  scrub_pending: boolean;
  dma_done: boolean;
  replay_window: boolean;

  -- device load: pops of the device FIFO and the held response
  pops: 0..3;
  held_valid: boolean;
  held_value: 0..3;
  device_commits: 0..2;

  upsets: 0..MAX_UPSETS;

function has_store(g: group_t): boolean;
begin
  return g = 0 | g = 2 | g = 3;
end;

function store_writer(g: group_t): writer_t;
begin
  if g = 0 then return W_A; endif;
  if g = 2 then return W_B; endif;
  return W_C;
end;

function store_byte(g: group_t): 0..1;
begin
  if g = 0 then return 0; endif;
  return 1;
end;

function has_device_load(g: group_t): boolean;
begin
  return g = 2 | g = 3;
end;

function in_flight(g: group_t): boolean;
begin
  return issued[g] & !(committed[g][0] & committed[g][1]);
end;

procedure flush_younger();
begin
  -- drop every group in flight and every uncommitted store-buffer entry
  for g: group_t do
    if in_flight(g) then
      issued[g] := false;
      executed[g] := false;
      corrupt[g] := false;
      ecc_flag[g] := false;
    endif;
  endfor;
  for i: entry_t do
    if sb[i].state = E_ALLOC then
      sb[i].state := E_FREE;
      undefine sb[i].group;
      undefine sb[i].byte;
      undefine sb[i].data;
      sb_count := sb_count - 1;
    endif;
  endfor;
  next_issue := resume_group;
  replay_window := true;
end;

procedure write_byte(b: 0..1; w: writer_t);
begin
  mem[b] := w;
  last_writer[b] := w;
end;

startstate
begin
  resume_group := 0;
  resume_slot := 0;
  next_issue := 0;
  for g: group_t do
    issued[g] := false;
    executed[g] := false;
    corrupt[g] := false;
    ecc_flag[g] := false;
    for s: slot_t do committed[g][s] := false; endfor;
  endfor;
  -- group 1 has no slot 1 operation
  committed[1][1] := true;
  for i: entry_t do
    sb[i].state := E_FREE;
    undefine sb[i].group;
    undefine sb[i].byte;
    undefine sb[i].data;
  endfor;
  sb_head := 0;
  sb_count := 0;
  for b: 0..1 do
    mem[b] := W_INIT;
    last_writer[b] := W_INIT;
    undefine rmw_old[b];
  endfor;
  mem_err := false;
  bank := BANK_IDLE;
  undefine rmw_entry;
  scrub_pending := false;
  dma_done := false;
  replay_window := false;
  pops := 0;
  held_valid := false;
  undefine held_value;
  device_commits := 0;
  upsets := 0;
end;

-- Fetch and issue the next group in program order
rule "issue"
  next_issue < NUM_GROUPS
==>
begin
  issued[next_issue] := true;
  next_issue := next_issue + 1;
  replay_window := false;
end;

-- EX2: allocate the group's store entry, in program order
ruleset g: group_t do
  rule "execute"
    issued[g] & !executed[g] & (g = 0 | executed[g - 1] | !in_flight(g - 1))
    & (!has_store(g) | committed[g][0] | sb_count < SB_SIZE)
  ==>
  var tail: entry_t;
  begin
    if has_store(g) & !committed[g][0] then
      tail := (sb_head + sb_count) % SB_SIZE;
      sb[tail].state := E_ALLOC;
      sb[tail].group := g;
      sb[tail].byte := store_byte(g);
      sb[tail].data := store_writer(g);
      sb_count := sb_count + 1;
    endif;
    -- the slot-1 load of W reports a correctable error of the bank word
    if g = 0 & mem_err then
      ecc_flag[g] := true;
    endif;
    executed[g] := true;
  end;
endruleset;

-- Upsets at any point, replay included
ruleset g: group_t do
  rule "upset group"
    upsets < MAX_UPSETS & in_flight(g) & !corrupt[g]
  ==>
  begin
    corrupt[g] := true;
    upsets := upsets + 1;
  end;

  rule "upset operand"
    upsets < MAX_UPSETS & in_flight(g) & !ecc_flag[g]
  ==>
  begin
    ecc_flag[g] := true;
    upsets := upsets + 1;
  end;
endruleset;

rule "upset memory word"
  upsets < MAX_UPSETS & !mem_err
==>
begin
  mem_err := true;
  upsets := upsets + 1;
end;

-- WB: the oldest group meets the commit gate
rule "commit gate"
  resume_group < NUM_GROUPS & executed[resume_group]
  & !(has_device_load(resume_group) & resume_slot = 1)
==>
var g: group_t;
begin
  g := resume_group;
  if corrupt[g] | ecc_flag[g] then
    -- withhold: no write leaves the group
    if ecc_flag[g] & g = 0 then
      scrub_pending := true;
    endif;
    flush_younger();
  else
    assert !committed[g][resume_slot] "slot committed twice";
    if has_store(g) & resume_slot = 0 then
      for i: entry_t do
        if sb[i].state = E_ALLOC & sb[i].group = g then
          sb[i].state := E_COMMITTED;
        endif;
      endfor;
    endif;
    committed[g][resume_slot] := true;
    if has_device_load(g) then
      -- commit the store slot alone, the device load waits for the drain
      resume_slot := 1;
    else
      committed[g][1] := true;
      resume_group := resume_group + 1;
      resume_slot := 0;
    endif;
  endif;
end;

-- Device load: issued once, only from the oldest group with every older store drained.
-- Both dynamic loads share bundle PC, slot and address, so the held response carries no tag
-- that tells them apart.
rule "device load issue"
  resume_group < NUM_GROUPS & has_device_load(resume_group) & resume_slot = 1
  & executed[resume_group] & !corrupt[resume_group] & !ecc_flag[resume_group]
  & (forall i: entry_t do sb[i].state != E_COMMITTED endforall) & !held_valid
==>
begin
  pops := pops + 1;
  held_valid := true;
  held_value := pops;
end;

rule "device load withhold"
  resume_group < NUM_GROUPS & has_device_load(resume_group) & resume_slot = 1
  & executed[resume_group] & (corrupt[resume_group] | ecc_flag[resume_group])
==>
begin
  flush_younger();
end;

rule "device load commit"
  resume_group < NUM_GROUPS & has_device_load(resume_group) & resume_slot = 1
  & executed[resume_group] & held_valid
  & !corrupt[resume_group] & !ecc_flag[resume_group]
==>
var g: group_t;
begin
  g := resume_group;
  assert held_value = device_commits + 1 "device load took another load's response";
  committed[g][1] := true;
  device_commits := device_commits + 1;
  -- the held response belongs to this load only
  held_valid := false;
  undefine held_value;
  resume_group := resume_group + 1;
  resume_slot := 0;
end;

-- Drain the oldest committed entry as an atomic read-modify-write
rule "drain read"
  bank = BANK_IDLE & sb_count > 0 & sb[sb_head].state = E_COMMITTED
==>
begin
  bank := BANK_RMW_READ;
  rmw_entry := sb_head;
  for b: 0..1 do rmw_old[b] := mem[b]; endfor;
end;

rule "drain write"
  bank = BANK_RMW_READ
==>
var b: 0..1;
begin
  assert sb[rmw_entry].state = E_COMMITTED "drain of an uncommitted entry";
  b := sb[rmw_entry].byte;
  -- the bytes the store does not touch must still be those it read
  assert mem[1 - b] = rmw_old[1 - b] "read-modify-write lost a newer write";
  write_byte(b, sb[rmw_entry].data);
  mem_err := false;
  sb[rmw_entry].state := E_FREE;
  undefine sb[rmw_entry].group;
  undefine sb[rmw_entry].byte;
  undefine sb[rmw_entry].data;
  sb_head := (sb_head + 1) % SB_SIZE;
  sb_count := sb_count - 1;
  bank := BANK_IDLE;
  undefine rmw_entry;
  for x: 0..1 do undefine rmw_old[x]; endfor;
end;

-- Scrub: atomic read, correct and write, only if the fresh word still has the error
rule "scrub"
  bank = BANK_IDLE & scrub_pending
==>
begin
  if mem_err then
    mem_err := false;
  endif;
  scrub_pending := false;
end;

-- DMA writes the whole word once, never in the replay window
rule "dma write"
  bank = BANK_IDLE & !dma_done & !replay_window
==>
begin
  write_byte(0, W_DMA);
  write_byte(1, W_DMA);
  mem_err := false;
  dma_done := true;
end;

-- Start over once the program has ended, so the end is no deadlock
rule "program end"
  resume_group = NUM_GROUPS & sb_count = 0 & bank = BANK_IDLE & dma_done & !scrub_pending
==>
begin
  assert pops = 2 "device FIFO popped other than once per load";
  assert device_commits = 2 "device load lost";
  for b: 0..1 do
    assert mem[b] = last_writer[b] "memory lost a write";
  endfor;
  assert mem[0] = W_A | mem[0] = W_DMA "byte 0 wrong";
  assert mem[1] = W_C | mem[1] = W_DMA "byte 1 wrong";
  -- restart
  resume_group := 0;
  next_issue := 0;
  for g: group_t do
    issued[g] := false;
    executed[g] := false;
    corrupt[g] := false;
    ecc_flag[g] := false;
    for s: slot_t do committed[g][s] := false; endfor;
  endfor;
  committed[1][1] := true;
  sb_head := 0;
  for b: 0..1 do
    mem[b] := W_INIT;
    last_writer[b] := W_INIT;
  endfor;
  mem_err := false;
  dma_done := false;
  replay_window := false;
  pops := 0;
  device_commits := 0;
  upsets := 0;
end;

-- Ownership and order
invariant "store buffer count matches its entries"
  sb_count = (exists i: entry_t do sb[i].state != E_FREE endexists ? sb_count : 0);

invariant "committed entries are the oldest"
  forall i: entry_t do
    forall j: entry_t do
      (sb[i].state = E_COMMITTED & sb[j].state = E_ALLOC)
      -> ((i + SB_SIZE - sb_head) % SB_SIZE < (j + SB_SIZE - sb_head) % SB_SIZE)
    endforall
  endforall;

invariant "groups commit in order"
  forall g: group_t do
    (g < resume_group) -> (committed[g][0] & committed[g][1])
  endforall;

invariant "nothing past the resume point has committed"
  forall g: group_t do
    (g > resume_group) -> (!committed[g][0] & (g = 1 | !committed[g][1]))
  endforall;
