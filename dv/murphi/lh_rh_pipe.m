-- tracker pipeline of one subchannel, cycle by cycle, against the sequential algorithm

const
  SUBBANKS: 2;
  ROWS: 2;
  ENTRIES: 1;
  T: 3;
  L: 1;

type
  subbank_t: scalarset(SUBBANKS);
  row_t: scalarset(ROWS);
  entry_t: 0..ENTRIES - 1;
  entry_count_t: 0..ENTRIES;
  count_t: 0..T;
  spill_t: 0..L;
  age_t: 0..2;

  mode_t: enum { LIGHT, HEAVY, OVERLAP };
  word_state_t: enum { WORD, FRESH_LIGHT, FRESH_HEAVY };

  entry_rec_t: record
    tag: row_t;
    count: count_t;
  end;

  -- bad stands for any parity error in the word as stored, injected for one
  -- made by RH_INJECT
  word_t: record
    entry: array [entry_t] of entry_rec_t;
    spill: spill_t;
    mode: mode_t;
    bad: boolean;
    injected: boolean;
  end;

  -- ACT in stage B with the RAM data that its stage A read returned
  read_reg_t: record
    valid: boolean;
    subbank: subbank_t;
    row: row_t;
    data: word_t;
  end;

  -- stage B register, the ACT in stage C
  b_reg_t: record
    valid: boolean;
    subbank: subbank_t;
    row: row_t;
    word: word_t;
    from_ram: boolean;
  end;

  d_reg_t: record
    valid: boolean;
    subbank: subbank_t;
    word: word_t;
  end;

  e_reg_t: record
    valid: boolean;
    subbank: subbank_t;
    word: word_t;
  end;

var
  ram: array [subbank_t] of word_t;
  state: array [subbank_t] of word_state_t;
  age: array [subbank_t] of age_t;
  inject: boolean;
  read_reg: read_reg_t;
  b_reg: b_reg_t;
  d_reg: d_reg_t;
  e_reg: e_reg_t;

  -- sequential algorithm, boundaries and clears applied at once
  seq: array [subbank_t] of word_t;
  seq_lost: array [subbank_t] of boolean;

-- table algorithm, shared by both models

function fresh(m: mode_t): word_t;
var w: word_t;
begin
  undefine w;
  for e: entry_t do
    w.entry[e].count := 0;
  end;
  w.spill := 0;
  w.mode := m;
  w.bad := false;
  w.injected := false;
  return w;
end;

function after_boundaries(w: word_t; n: age_t): word_t;
begin
  if n = 0 then
    return w;
  elsif n = 1 & w.mode = HEAVY then
    return fresh(OVERLAP);
  else
    return fresh(LIGHT);
  end;
end;

procedure count_act(var w: word_t; r: row_t; var trigger: boolean);
var hit: entry_count_t;
    free: entry_count_t;
begin
  trigger := false;
  hit := ENTRIES;
  free := ENTRIES;
  for e: entry_t do
    if w.entry[e].count > 0 then
      if w.entry[e].tag = r then
        hit := e;
      end;
    elsif free = ENTRIES then
      free := e;
    end;
  end;

  if hit < ENTRIES then
    w.entry[hit].count := w.entry[hit].count + 1;
    if w.entry[hit].count + w.spill >= T then
      trigger := true;
      w.entry[hit].count := 0;
      undefine w.entry[hit].tag;
    end;
  elsif free < ENTRIES then
    w.entry[free].tag := r;
    w.entry[free].count := 1;
  else
    for e: entry_t do
      w.entry[e].count := w.entry[e].count - 1;
      if w.entry[e].count = 0 then
        undefine w.entry[e].tag;
      end;
    end;
    if w.mode != HEAVY then
      w.spill := w.spill + 1;
      if w.spill = L then
        w.mode := HEAVY;
      end;
    end;
  end;
end;

function same_word(a: word_t; b: word_t): boolean;
begin
  if a.spill != b.spill | a.mode != b.mode then
    return false;
  end;
  for e: entry_t do
    if a.entry[e].count != b.entry[e].count then
      return false;
    end;
    if a.entry[e].count > 0 then
      if a.entry[e].tag != b.entry[e].tag then
        return false;
      end;
    end;
  end;
  return true;
end;

-- pipeline helpers

function in_flight(s: subbank_t): boolean;
begin
  return (read_reg.valid & read_reg.subbank = s)
       | (b_reg.valid & b_reg.subbank = s)
       | (d_reg.valid & d_reg.subbank = s);
end;

-- the word that an ACT to an idle sub-bank would count on
function current_word(s: subbank_t): word_t;
begin
  switch state[s]
  case FRESH_LIGHT:
    return after_boundaries(fresh(LIGHT), age[s]);
  case FRESH_HEAVY:
    return after_boundaries(fresh(HEAVY), age[s]);
  else
    return after_boundaries(ram[s], age[s]);
  end;
end;

function holds_sequential(s: subbank_t): boolean;
var w: word_t;
begin
  w := current_word(s);
  return same_word(w, seq[s]);
end;

-- a boundary keeps only the header of a word
function cut(w: word_t; n: age_t): word_t;
var v: word_t;
begin
  if isundefined(w.mode) then
    return w;
  end;
  v := fresh(LIGHT);
  if n = 1 & w.mode = HEAVY then
    v.mode := HEAVY;
  end;
  v.bad := w.bad;
  v.injected := w.injected;
  return v;
end;

-- words that no later stage C can use are undefined, and every copy of the
-- word of a sub-bank that has seen a boundary is cut down to what the boundary
-- keeps, so that stale copies do not split states
procedure drop_stale();
begin
  for s: subbank_t do
    if state[s] != WORD then
      undefine ram[s];
    elsif age[s] > 0 then
      ram[s] := cut(ram[s], age[s]);
      if read_reg.valid & read_reg.subbank = s then
        read_reg.data := cut(read_reg.data, age[s]);
      end;
      if b_reg.valid & b_reg.subbank = s then
        b_reg.word := cut(b_reg.word, age[s]);
      end;
      if d_reg.valid & d_reg.subbank = s then
        d_reg.word := cut(d_reg.word, age[s]);
      end;
      if e_reg.valid & e_reg.subbank = s then
        e_reg.word := cut(e_reg.word, age[s]);
      end;
    end;
  end;

  if !e_reg.valid | !read_reg.valid | read_reg.subbank != e_reg.subbank then
    undefine e_reg;
    e_reg.valid := false;
  elsif state[e_reg.subbank] != WORD then
    undefine e_reg.word;
  end;

  if !read_reg.valid then
    undefine read_reg;
    read_reg.valid := false;
  elsif state[read_reg.subbank] != WORD | e_reg.valid
        | (d_reg.valid & d_reg.subbank = read_reg.subbank) then
    undefine read_reg.data;
  end;

  if !b_reg.valid then
    undefine b_reg;
    b_reg.valid := false;
  elsif state[b_reg.subbank] != WORD | (d_reg.valid & d_reg.subbank = b_reg.subbank) then
    undefine b_reg.word;
    undefine b_reg.from_ram;
  end;

  if !d_reg.valid then
    undefine d_reg;
    d_reg.valid := false;
  elsif state[d_reg.subbank] != WORD then
    undefine d_reg.word;
  end;
end;

startstate "reset"
begin
  undefine ram;
  for s: subbank_t do
    state[s] := FRESH_LIGHT;
    age[s] := 0;
    seq[s] := fresh(LIGHT);
    seq_lost[s] := false;
  end;
  inject := false;
  undefine read_reg;
  read_reg.valid := false;
  undefine b_reg;
  b_reg.valid := false;
  undefine d_reg;
  d_reg.valid := false;
  undefine e_reg;
  e_reg.valid := false;
end;

-- one clock cycle with the ACT entering stage A (if any), a window tick of the
-- rank and a fresh HEAVY clear of every sub-bank
procedure clock(next_read: read_reg_t; tick: boolean; fresh_heavy: boolean);
var s: subbank_t;
    w: word_t;
    from_ram: boolean;
    found: boolean;
    trigger: boolean;
    seq_trigger: boolean;
    next_b: b_reg_t;
    next_d: d_reg_t;
    next_e: e_reg_t;
begin
  undefine next_b;
  undefine next_d;
  undefine next_e;
  next_b.valid := false;
  next_d.valid := false;
  next_e.valid := false;

  -- stage D: its copy for stage E, the RAM write comes after the stage A read
  if d_reg.valid then
    next_e.valid := true;
    next_e.subbank := d_reg.subbank;
    next_e.word := d_reg.word;
  end;

  -- stage C: state and age, parity check, table update, trigger
  if b_reg.valid then
    s := b_reg.subbank;
    found := false;
    if state[s] = FRESH_LIGHT then
      w := fresh(LIGHT);
    elsif state[s] = FRESH_HEAVY then
      w := fresh(HEAVY);
    else
      if d_reg.valid & d_reg.subbank = s then
        w := d_reg.word;
        from_ram := false;
      else
        w := b_reg.word;
        from_ram := b_reg.from_ram;
      end;
      if isundefined(w.mode) then
        error "stage C counted on a stale word";
      end;
      if w.bad & from_ram then
        found := true;
        w := fresh(HEAVY);
      end;
    end;
    if !found then
      w := after_boundaries(w, age[s]);
    end;

    if seq_lost[s] & !found then
      error "an ACT counted on a word with a parity error without finding it";
    end;
    if found & !seq_lost[s] & !b_reg.word.injected then
      error "a parity error was found in a good word";
    end;
    if found then
      seq[s] := fresh(HEAVY);
      seq_lost[s] := false;
    end;
    if !same_word(w, seq[s]) then
      error "stage C word differs from the sequential table";
    end;

    count_act(w, b_reg.row, trigger);
    count_act(seq[s], b_reg.row, seq_trigger);
    if !same_word(w, seq[s]) | trigger != seq_trigger then
      error "updated word or trigger differs from the sequential algorithm";
    end;

    -- the trigger leaves from stage D whatever happens meanwhile, so it is
    -- checked here and not carried, and a sample changes no table, so the draw
    -- is left out
    next_d.valid := true;
    next_d.subbank := s;
    next_d.word := w;
  end;

  -- stage B: RAM data or a forwarded word into the B register
  if read_reg.valid then
    s := read_reg.subbank;
    next_b.valid := true;
    next_b.subbank := s;
    next_b.row := read_reg.row;
    if d_reg.valid & d_reg.subbank = s then
      next_b.word := d_reg.word;
      next_b.from_ram := false;
    elsif e_reg.valid & e_reg.subbank = s then
      next_b.word := e_reg.word;
      next_b.from_ram := false;
    else
      next_b.word := read_reg.data;
      next_b.from_ram := true;
    end;
  end;

  -- only the RAM copy carries an injected parity error
  if d_reg.valid then
    ram[d_reg.subbank] := d_reg.word;
    if inject & !isundefined(d_reg.word.mode) then
      ram[d_reg.subbank].bad := true;
      ram[d_reg.subbank].injected := true;
    end;
    inject := false;
  end;

  -- state and age flops
  for k: subbank_t do
    if b_reg.valid & b_reg.subbank = k then
      state[k] := WORD;
      age[k] := tick ? 1 : 0;
    elsif tick & age[k] < 2 then
      age[k] := age[k] + 1;
    end;
    if fresh_heavy then
      state[k] := FRESH_HEAVY;
      age[k] := 0;
    end;
  end;

  -- sequential model: the boundary and the clear after the update
  for k: subbank_t do
    if tick then
      seq[k] := after_boundaries(seq[k], 1);
    end;
    if fresh_heavy then
      seq[k] := fresh(HEAVY);
      seq_lost[k] := false;
    end;
  end;

  read_reg := next_read;
  b_reg := next_b;
  d_reg := next_d;
  e_reg := next_e;
  drop_stale();
end;

-- stage A reads the RAM before this cycle's write
ruleset subbank: subbank_t; row: row_t; tick: boolean; fresh_heavy: boolean do
  rule "cycle with an ACT"
    true
  ==>
  var act: read_reg_t;
  begin
    act.valid := true;
    act.subbank := subbank;
    act.row := row;
    act.data := ram[subbank];
    clock(act, tick, fresh_heavy);
  end;
end;

ruleset tick: boolean; fresh_heavy: boolean do
  rule "cycle without an ACT"
    true
  ==>
  var act: read_reg_t;
  begin
    undefine act;
    act.valid := false;
    clock(act, tick, fresh_heavy);
  end;
end;

-- RH_INJECT: the next word written back carries a wrong header parity
rule "inject parity"
  !inject
==>
begin
  inject := true;
end;

-- a stored word goes bad while its sub-bank is idle
ruleset s: subbank_t do
  rule "RAM word error"
    state[s] = WORD & !in_flight(s) & !seq_lost[s]
  ==>
  begin
    if isundefined(ram[s].mode) then
      error "an idle sub-bank in WORD state has no word in the RAM";
    end;
    ram[s].bad := true;
    seq_lost[s] := true;
  end;
end;

invariant "an idle sub-bank holds the sequential word"
  forall s: subbank_t do
    (!in_flight(s) & !seq_lost[s]) -> holds_sequential(s)
  end;
