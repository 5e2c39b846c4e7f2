-- Load-store pipeline, cycle by cycle
--
-- One DTCM bank holds two words of two bytes each. Each bundle has a slot-0 store (none,
-- byte or word) and a slot-1 word load (none or one of the words), and may be split in
-- mandatory mode, in which case its second group carries no memory operation. Every rule
-- firing is one clock cycle. The choices of each cycle are the operations of a newly issued
-- bundle, whether it splits, and whether the group in WB is withheld by an upset.

const
  NUM_BUNDLES: 3;
  SB_SIZE: 2;
  DRAIN_STEPS: 4;
  MAX_UPSETS: 1;

type
  bundle_t: 0..NUM_BUNDLES - 1;
  fetch_t: 0..NUM_BUNDLES;
  word_t: 0..1;
  byte_t: 0..1;
  value_t: 0..NUM_BUNDLES;
  mask_t: 0..3;
  entry_t: 0..SB_SIZE - 1;
  count_t: 0..SB_SIZE;
  step_count_t: 0..DRAIN_STEPS;
  store_kind_t: enum { ST_NONE, ST_BYTE0, ST_BYTE1, ST_WORD };
  bank_t: enum { BANK_FREE, BANK_RMW };

  op_rec: record
    store: store_kind_t;
    store_word: word_t;
    load: boolean;
    load_word: word_t;
    split: boolean;
  end;

  stage_rec: record
    valid: boolean;
    id: bundle_t;
    second: boolean;
    fresh: boolean;
    granted: boolean;
    waiting: boolean;
    steps: step_count_t;
    data: array [byte_t] of value_t;
  end;

  entry_rec: record
    used: boolean;
    committed: boolean;
    id: bundle_t;
    word: word_t;
    mask: mask_t;
    steps: step_count_t;
  end;

var
  prog: array [bundle_t] of op_rec;
  chosen: array [bundle_t] of boolean;
  fetch: fetch_t;
  second_pending: boolean;
  ex1: stage_rec;
  ex2: stage_rec;
  ck: stage_rec;
  wb: stage_rec;
  sb: array [entry_t] of entry_rec;
  sb_head: entry_t;
  sb_count: count_t;
  mem: array [word_t] of array [byte_t] of value_t;
  reference: array [word_t] of array [byte_t] of value_t;
  bank: bank_t;
  rmw_entry: entry_t;
  committed_count: fetch_t;
  upsets: 0..MAX_UPSETS;

function mask_of(kind: store_kind_t): mask_t;
begin
  switch kind
    case ST_BYTE0: return 1;
    case ST_BYTE1: return 2;
    case ST_WORD: return 3;
  else
    return 0;
  endswitch;
end;

function has_byte(mask: mask_t; b: byte_t): boolean;
begin
  return (b = 0 & (mask = 1 | mask = 3)) | (b = 1 & (mask = 2 | mask = 3));
end;

procedure clear_stage(var s: stage_rec);
begin
  s.valid := false;
  undefine s.id;
  s.second := false;
  s.fresh := false;
  s.granted := false;
  s.waiting := false;
  s.steps := 0;
  for b: byte_t do undefine s.data[b]; endfor;
end;

procedure clear_entry(var e: entry_rec);
begin
  e.used := false;
  e.committed := false;
  undefine e.id;
  undefine e.word;
  undefine e.mask;
  e.steps := 0;
end;

function is_load(s: stage_rec): boolean;
begin
  return s.valid & !s.second & prog[s.id].load;
end;

function is_store(s: stage_rec): boolean;
begin
  return s.valid & !s.second & prog[s.id].store != ST_NONE;
end;

-- Index of the i-th oldest entry
function entry_at(i: count_t): entry_t;
begin
  return (sb_head + i) % SB_SIZE;
end;

startstate
begin
  for i: bundle_t do
    chosen[i] := false;
    undefine prog[i];
  endfor;
  fetch := 0;
  second_pending := false;
  clear_stage(ex1);
  clear_stage(ex2);
  clear_stage(ck);
  clear_stage(wb);
  for i: entry_t do clear_entry(sb[i]); endfor;
  sb_head := 0;
  sb_count := 0;
  for w: word_t do
    for b: byte_t do
      mem[w][b] := 0;
      reference[w][b] := 0;
    endfor;
  endfor;
  bank := BANK_FREE;
  undefine rmw_entry;
  committed_count := 0;
  upsets := 0;
end;

ruleset st: store_kind_t; sw: word_t; ld: boolean; lw: word_t; split: boolean;
        upset: boolean do
rule "cycle"
  -- take choices only where they matter, to keep the state space small
  (fetch < NUM_BUNDLES & !chosen[fetch] & !second_pending
   | (st = ST_NONE & sw = 0 & !ld & lw = 0 & !split))
  & (!upset | (wb.valid & upsets < MAX_UPSETS))
  & committed_count < NUM_BUNDLES
==>
var
  step: boolean;
  stall_ex1: boolean;
  stall_ex2: boolean;
  flush: boolean;
  bank_used: boolean;
  awaited: count_t;
  found: boolean;
  covered: boolean;
  stores_in_flight: count_t;
  e: entry_t;
  tail: entry_t;
begin
  -- Steps skip only the first cycle of a second group in EX1
  step := !(ex1.valid & ex1.second & ex1.fresh);
  flush := false;
  bank_used := false;
  found := false;

  -- WB: commit or withhold
  if wb.valid then
    if upset then
      upsets := upsets + 1;
      flush := true;
    else
      if !wb.second then
        if prog[wb.id].store != ST_NONE then
          for b: byte_t do
            if has_byte(mask_of(prog[wb.id].store), b) then
              reference[prog[wb.id].store_word][b] := wb.id + 1;
            endif;
          endfor;
          -- the oldest uncommitted entry belongs to this group
          for i: count_t do
            if i < sb_count then
              e := entry_at(i);
              if !found & sb[e].used & !sb[e].committed then
                assert sb[e].id = wb.id "store buffer out of order";
                sb[e].committed := true;
                found := true;
              endif;
            endif;
          endfor;
          assert found "committed store has no entry";
        endif;
        if prog[wb.id].load then
          for b: byte_t do
            assert wb.data[b] = reference[prog[wb.id].load_word][b] "load returned a wrong byte";
          endfor;
        endif;
      endif;
      if wb.second | !prog[wb.id].split then
        committed_count := committed_count + 1;
      endif;
    endif;
  endif;
  found := false;

  -- Count steps toward drain eligibility
  if step then
    for i: entry_t do
      if sb[i].used & sb[i].steps < DRAIN_STEPS then
        sb[i].steps := sb[i].steps + 1;
      endif;
    endfor;
    if ck.valid & ck.steps < DRAIN_STEPS then ck.steps := ck.steps + 1; endif;
    if wb.valid & wb.steps < DRAIN_STEPS then wb.steps := wb.steps + 1; endif;
  endif;

  -- EX2: forward from the youngest older entry of the word, or wait on a partial overlap
  stall_ex2 := false;
  if is_load(ex2) & ex2.fresh & !ex2.waiting then
    for i: count_t do
      if i < sb_count then
        e := entry_at(i);
        if sb[e].word = prog[ex2.id].load_word then
          if sb[e].mask = 3 then
            for b: byte_t do ex2.data[b] := sb[e].id + 1; endfor;
            ex2.waiting := false;
          else
            ex2.waiting := true;
          endif;
        endif;
      endif;
    endfor;
    -- merge the same bundle's slot-0 store byte by byte
    if !ex2.waiting & prog[ex2.id].store != ST_NONE
       & prog[ex2.id].store_word = prog[ex2.id].load_word then
      for b: byte_t do
        if has_byte(mask_of(prog[ex2.id].store), b) then
          ex2.data[b] := ex2.id + 1;
        endif;
      endfor;
    endif;
  endif;
  if ex2.waiting then
    stall_ex2 := true;
  endif;

  -- Bank: finish a read-modify-write, else serve the awaited drain, loads, then drains
  if step then
    if bank = BANK_RMW then
      for b: byte_t do
        if has_byte(sb[rmw_entry].mask, b) then
          mem[sb[rmw_entry].word][b] := sb[rmw_entry].id + 1;
        endif;
      endfor;
      clear_entry(sb[rmw_entry]);
      sb_head := (sb_head + 1) % SB_SIZE;
      sb_count := sb_count - 1;
      bank := BANK_FREE;
      undefine rmw_entry;
      bank_used := true;
    endif;

    -- the head entry drains first when a load in EX2 waits on it
    if !bank_used & ex2.waiting & sb_count > 0 then
      e := sb_head;
      if sb[e].committed & sb[e].steps >= DRAIN_STEPS then
        if sb[e].mask = 3 then
          for b: byte_t do mem[sb[e].word][b] := sb[e].id + 1; endfor;
          clear_entry(sb[e]);
          sb_head := (sb_head + 1) % SB_SIZE;
          sb_count := sb_count - 1;
        else
          bank := BANK_RMW;
          rmw_entry := e;
        endif;
        bank_used := true;
      endif;
    endif;

    -- a waiting load whose overlap has drained reads the bank again
    if !bank_used & ex2.waiting then
      covered := true;
      for i: count_t do
        if i < sb_count then
          e := entry_at(i);
          if sb[e].word = prog[ex2.id].load_word & sb[e].mask != 3 then
            covered := false;
          endif;
        endif;
      endfor;
      if covered then
        ex2.waiting := false;
        ex2.granted := false;
        for b: byte_t do ex2.data[b] := mem[prog[ex2.id].load_word][b]; endfor;
        bank_used := true;
      endif;
    endif;

    -- a load reads the bank only in the cycle its group can leave EX1, so that no drain
    -- can change the word between its read and its use
    if !bank_used & is_load(ex1) & !ex1.granted & !stall_ex2 then
      for b: byte_t do ex1.data[b] := mem[prog[ex1.id].load_word][b]; endfor;
      ex1.granted := true;
      bank_used := true;
    endif;

    if !bank_used & sb_count > 0 & bank = BANK_FREE then
      e := sb_head;
      if sb[e].committed & sb[e].steps >= DRAIN_STEPS then
        if sb[e].mask = 3 then
          for b: byte_t do mem[sb[e].word][b] := sb[e].id + 1; endfor;
          clear_entry(sb[e]);
          sb_head := (sb_head + 1) % SB_SIZE;
          sb_count := sb_count - 1;
        else
          bank := BANK_RMW;
          rmw_entry := e;
        endif;
        bank_used := true;
      endif;
    endif;
  endif;

  -- EX1: a load without its bank read holds the group
  stall_ex1 := is_load(ex1) & !ex1.granted;

  -- Withhold: drop every younger group and every uncommitted entry, refetch this bundle
  if flush then
    -- a withheld second group replays alone, its first group has committed
    fetch := wb.id;
    second_pending := wb.second;
    clear_stage(ex1);
    clear_stage(ex2);
    clear_stage(ck);
    clear_stage(wb);
    for i: entry_t do
      if sb[i].used & !sb[i].committed then
        clear_entry(sb[i]);
        sb_count := sb_count - 1;
      endif;
    endfor;
  else
    -- Advance WB, CK, EX2
    wb := ck;
    if stall_ex2 then
      clear_stage(ck);
      -- data read again after the drain is forwarded and merged next cycle
      ex2.fresh := !ex2.waiting;
      ex1.fresh := false;
    else
      ck := ex2;
      ck.fresh := false;
      -- allocate the store entry as the group leaves EX2
      if is_store(ex2) then
        assert sb_count < SB_SIZE "store buffer overflow";
        tail := entry_at(sb_count);
        sb[tail].used := true;
        sb[tail].committed := false;
        sb[tail].id := ex2.id;
        sb[tail].word := prog[ex2.id].store_word;
        sb[tail].mask := mask_of(prog[ex2.id].store);
        -- steps the group waited in EX2 do not count toward drain eligibility
        if step then sb[tail].steps := 1; else sb[tail].steps := 0; endif;
        sb_count := sb_count + 1;
      endif;
      if stall_ex1 then
        clear_stage(ex2);
        ex1.fresh := false;
      else
        ex2 := ex1;
        ex2.fresh := true;
        ex2.steps := 0;
        clear_stage(ex1);
      endif;
    endif;

    -- Issue into EX1 when it is free
    stores_in_flight := 0;
    if is_store(ex1) then stores_in_flight := stores_in_flight + 1; endif;
    if is_store(ex2) then stores_in_flight := stores_in_flight + 1; endif;
    if !ex1.valid & second_pending then
      ex1.valid := true;
      ex1.id := fetch;
      ex1.second := true;
      ex1.fresh := true;
      second_pending := false;
      fetch := fetch + 1;
    elsif !ex1.valid & fetch < NUM_BUNDLES then
      if !chosen[fetch] then
        prog[fetch].store := st;
        prog[fetch].store_word := sw;
        prog[fetch].load := ld;
        prog[fetch].load_word := lw;
        prog[fetch].split := split;
        chosen[fetch] := true;
      endif;
      if prog[fetch].store = ST_NONE | sb_count + stores_in_flight < SB_SIZE then
        ex1.valid := true;
        ex1.id := fetch;
        ex1.second := false;
        ex1.fresh := true;
        ex1.granted := false;
        if prog[fetch].split then
          second_pending := true;
        else
          fetch := fetch + 1;
        endif;
      endif;
    endif;
  endif;
end;
endruleset;

-- Drain what is left, check memory and start over
rule "program end"
  committed_count = NUM_BUNDLES
==>
var e: entry_t;
begin
  while sb_count > 0 do
    e := sb_head;
    for b: byte_t do
      if has_byte(sb[e].mask, b) then
        mem[sb[e].word][b] := sb[e].id + 1;
      endif;
    endfor;
    clear_entry(sb[e]);
    sb_head := (sb_head + 1) % SB_SIZE;
    sb_count := sb_count - 1;
  end;
  if bank = BANK_RMW then
    bank := BANK_FREE;
    undefine rmw_entry;
  endif;
  for w: word_t do
    for b: byte_t do
      assert mem[w][b] = reference[w][b] "memory differs from program order";
    endfor;
  endfor;
  for i: bundle_t do
    chosen[i] := false;
    undefine prog[i];
  endfor;
  fetch := 0;
  second_pending := false;
  clear_stage(ex1);
  clear_stage(ex2);
  clear_stage(ck);
  clear_stage(wb);
  sb_head := 0;
  for w: word_t do
    for b: byte_t do
      mem[w][b] := 0;
      reference[w][b] := 0;
    endfor;
  endfor;
  committed_count := 0;
  upsets := 0;
end;

invariant "only committed entries leave through the bank"
  bank = BANK_RMW -> sb[rmw_entry].committed;

invariant "a waiting load is held in EX2"
  ex2.waiting -> is_load(ex2);
