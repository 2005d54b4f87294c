-- SIZES AND OPTIONS
const
  NUM_PORTS: 2;
  NUM_LINES: 2;
  NUM_TRK: 4;
  NUM_BYTES: 2;
  MAX_PIECES: 3;             -- pieces issued by port 0, port 1 issues one
  MAX_BURSTS: 2;             -- bursts issued by port 0, port 1 issues one
  BURST_PIECES: 2;           -- pieces of the first burst of port 0
  ALLOC_RETIRE_BYPASS: true; -- a new row leaves out entries retiring in its cycle
  PLACE_BYPASS: true;        -- a same-cycle placement keeps its line from closing or freeing
  COMMIT_OK_NEXT: true;      -- commit_ok flop built from next line state
  RACK_HOLD: true;
  FREEZE_COMMITS: true;      -- no commit in the lookup cycle
  FREEZE_WRITES: true;       -- no WriteBack taken by the engine in the lookup cycle
  DIRTY_WITH_COMMITS: true;  -- captured dirty bit includes the commits of the handshake cycle

type
  port_t: 0..NUM_PORTS-1;
  line_t: scalarset(NUM_LINES);
  trk_t: scalarset(NUM_TRK);
  byte_t: 0..NUM_BYTES-1;
  seq_t: 0..MAX_PIECES;
  piece_t: 1..MAX_PIECES;
  burst_t: 1..MAX_BURSTS;
  burst_count_t: 0..MAX_BURSTS;
  tag_t: 0..NUM_PORTS*MAX_PIECES;  -- 0 is the initial value, else 1 + port*MAX_PIECES + seq - 1
  byte_mask_t: array[byte_t] of boolean;
  line_data_t: array[byte_t] of tag_t;

  -- CLOSING covers an eviction whose WriteBack the engine has not yet taken,
  -- EVICTING one whose WriteBack is issued and waits for B.
  line_e: enum {L_FREE, L_REQUESTING, L_OWNED, L_LOST, L_SNOOPED, L_CLOSING, L_EVICTING};
  line_t_rec: record
    state: line_e;
    span: byte_mask_t;       -- bytes of live entries
    strobe: byte_mask_t;     -- bytes whose data have arrived
    sel: byte_mask_t;        -- slot holding the visible byte
    slot_a: line_data_t;     -- undefined while it holds no live byte
    slot_b: line_data_t;
    commit_ok: boolean;      -- flop seen by the tracker
    lock: boolean;           -- snoop between take and unlock
    rack_due: boolean;
  end;

  trk_rec: record
    valid: boolean;
    port: port_t;
    seq: seq_t;
    line: line_t;
    span: byte_mask_t;
    data_done: boolean;
    row: array[trk_t] of boolean;
    hold: boolean;           -- RACK waits for this entry
  end;

  snoop_stage_e: enum {S_IDLE, S_LOOKUP, S_DATA};

var
  lines: array[line_t] of line_t_rec;
  trk: array[trk_t] of trk_rec;
  issued: array[port_t] of seq_t;
  committed: array[port_t] of array[piece_t] of boolean;
  visible: array[line_t] of line_data_t;  -- committed image, updated at commit
  first_line: line_t;        -- line of the first piece until its sibling is placed
  two_ready: boolean;        -- two pieces of a port can commit, a function of the rest

  -- B queue, one entry per burst in AW order
  b_live: array[port_t] of array[burst_t] of seq_t;  -- pieces not yet retired
  b_sent: array[port_t] of burst_count_t;

  -- AC capture register and the stages behind it
  snoop_stage: snoop_stage_e;
  snoop_line: line_t;
  snoop_owned: boolean;
  snoop_wb_issued: boolean;
  snoop_dirty: boolean;
  snoop_data: boolean;       -- CR carries DataTransfer

-- HELPERS
-- A line counts as dirty once its image differs from the reset value of
-- memory, which stands for a fill with PassDirty after the first owner.
function image_dirty(v: line_data_t): boolean;
begin
  for b: byte_t do
    if v[b] != 0 then
      return true;
    end;
  end;
  return false;
end;

function piece_limit(p: port_t): seq_t;
begin
  if p = 0 then
    return MAX_PIECES;
  else
    return 1;
  end;
end;

function burst_limit(p: port_t): burst_count_t;
begin
  if p = 0 then
    return MAX_BURSTS;
  else
    return 1;
  end;
end;

-- Port 0 sends a two-piece burst and then a one-piece burst.
function burst_of(p: port_t; q: piece_t): burst_t;
begin
  if p = 0 & q > BURST_PIECES then
    return 2;
  else
    return 1;
  end;
end;

function burst_size(p: port_t; b: burst_t): seq_t;
begin
  if p = 0 & b = 1 then
    return BURST_PIECES;
  elsif b <= burst_limit(p) then
    return 1;
  else
    return 0;
  end;
end;

-- The second piece of a burst starts a new line.
function second_piece(p: port_t; q: piece_t): boolean;
begin
  return p = 0 & q = 2;
end;

function first_of_two(p: port_t; q: piece_t): boolean;
begin
  return p = 0 & q = 1;
end;

-- The two-piece burst crosses a line boundary in the middle of the burst,
-- so it writes the last byte of one line and the first byte of the next.
function span_legal(p: port_t; line: line_t; span: 1..3): boolean;
var q: piece_t;
begin
  q := issued[p] + 1;
  if first_of_two(p, q) then
    return span = 2;
  elsif second_piece(p, q) then
    return span = 1 & line != first_line;
  else
    return true;
  end;
end;

function older_bursts_done(p: port_t; q: piece_t): boolean;
begin
  for r: piece_t do
    if r <= piece_limit(p) & burst_of(p, r) < burst_of(p, q) & !committed[p][r] then
      return false;
    end;
  end;
  return true;
end;

function all_done(): boolean;
begin
  for p: port_t do
    for r: piece_t do
      if r <= piece_limit(p) & !committed[p][r] then
        return false;
      end;
    end;
    if b_sent[p] != burst_limit(p) then
      return false;
    end;
  end;
  return true;
end;

function tag(p: port_t; q: seq_t): tag_t;
begin
  return 1 + p * MAX_PIECES + q - 1;
end;

function read_byte(l: line_t; b: byte_t; pending: boolean): tag_t;
begin
  if lines[l].sel[b] != pending then
    return lines[l].slot_b[b];
  else
    return lines[l].slot_a[b];
  end;
end;

function span_meets(l: line_t; m: byte_mask_t): boolean;
begin
  for b: byte_t do
    if m[b] & lines[l].span[b] then
      return true;
    end;
  end;
  return false;
end;

function line_live(l: line_t): boolean;
begin
  for t: trk_t do
    if trk[t].valid & trk[t].line = l then
      return true;
    end;
  end;
  return false;
end;

function row_clear(t: trk_t): boolean;
begin
  for u: trk_t do
    if trk[t].row[u] then
      return false;
    end;
  end;
  return true;
end;

function ready(t: trk_t): boolean;
begin
  return trk[t].valid & trk[t].data_done & row_clear(t);
end;

function can_retire(t: trk_t): boolean;
begin
  return ready(t) & lines[trk[t].line].commit_ok;
end;

function hold_clear(l: line_t): boolean;
begin
  for t: trk_t do
    if trk[t].valid & trk[t].line = l & trk[t].hold then
      return false;
    end;
  end;
  return true;
end;

-- Only the pieces of the oldest live burst of a port have a clear row. The
-- round-robin pointer works on entry numbers, which the scalarset hides, so
-- the cycle input late picks the younger of two pieces that can commit.
function pick_retire(p: port_t; late: boolean): trk_t;
var best: trk_t;
var found: boolean;
begin
  found := false;
  undefine best;
  for t: trk_t do
    if trk[t].valid & trk[t].port = p & can_retire(t) then
      if found then
        assert burst_of(p, trk[t].seq) = burst_of(p, trk[best].seq)
          "pieces of two bursts of a port ready to commit";
        if late = (trk[t].seq > trk[best].seq) then
          best := t;
        end;
      else
        best := t;
        found := true;
      end;
    end;
  end;
  return best;
end;

-- Two pieces of one port can commit, so the late input matters.
function retire_choice(): boolean;
var count: 0..NUM_TRK;
begin
  for p: port_t do
    count := 0;
    for t: trk_t do
      if trk[t].valid & trk[t].port = p & can_retire(t) then
        count := count + 1;
      end;
    end;
    if count > 1 then
      return true;
    end;
  end;
  return false;
end;

function any_retire(p: port_t): boolean;
begin
  for t: trk_t do
    if trk[t].valid & trk[t].port = p & can_retire(t) then
      return true;
    end;
  end;
  return false;
end;

-- Every entry that can commit does so in this cycle.
function line_drains(l: line_t): boolean;
begin
  for t: trk_t do
    if trk[t].valid & trk[t].line = l & !can_retire(t) then
      return false;
    end;
  end;
  return true;
end;

function free_trk(): boolean;
begin
  for t: trk_t do
    if !trk[t].valid then
      return true;
    end;
  end;
  return false;
end;

-- Free entries hold no state and no row points at them, so any one will do.
function first_free(): trk_t;
var pick: trk_t;
begin
  undefine pick;
  for t: trk_t do
    if !trk[t].valid then
      pick := t;
    end;
  end;
  return pick;
end;

function span_mask(span: 1..3): byte_mask_t;
var m: byte_mask_t;
begin
  for b: byte_t do
    m[b] := (span = 1 & b = 0) | (span = 2 & b = 1) | span = 3;
  end;
  return m;
end;

-- A piece goes in if an entry is free and the line can take its bytes.
function place_fits(l: line_t; span: 1..3): boolean;
var st: line_e;
begin
  st := lines[l].state;
  if st = L_FREE then
    return free_trk();
  elsif st = L_REQUESTING | st = L_OWNED | st = L_LOST then
    for b: byte_t do
      if lines[l].span[b] & ((span = 1 & b = 0) | (span = 2 & b = 1) | span = 3) then
        return false;
      end;
    end;
    return free_trk();
  else
    return false;
  end;
end;

-- A fill end or eviction step that would change nothing is left to the idle
-- input. The snoop rules also drop a fill that ends in the cycle of an AC
-- handshake to its line. A close decision can come in the cycle that the
-- last entries of the line commit.
function event_acts(kind: 1..2; l: line_t): boolean;
var st: line_e;
begin
  st := lines[l].state;
  if kind = 1 then
    return st = L_REQUESTING;
  else
    return (st = L_OWNED & !lines[l].rack_due & line_drains(l)) |
           (st = L_CLOSING & !(FREEZE_WRITES & snoop_stage = S_LOOKUP)) |
           st = L_EVICTING;
  end;
end;

function data_waiting(p: 0..NUM_PORTS): boolean;
begin
  if p = NUM_PORTS then
    return true;
  end;
  for t: trk_t do
    if trk[t].valid & trk[t].port = p & !trk[t].data_done then
      return true;
    end;
  end;
  return false;
end;

-- Oldest entry of a port still waiting for data, in placement order.
function data_next(p: port_t; t: trk_t): boolean;
begin
  if !(trk[t].valid & trk[t].port = p & !trk[t].data_done) then
    return false;
  end;
  for u: trk_t do
    if trk[u].valid & trk[u].port = p & !trk[u].data_done & trk[u].seq < trk[t].seq then
      return false;
    end;
  end;
  return true;
end;

procedure clear_entry(t: trk_t);
begin
  trk[t].valid := false;
  undefine trk[t].port;
  undefine trk[t].seq;
  undefine trk[t].line;
  for b: byte_t do
    trk[t].span[b] := false;
  end;
  trk[t].data_done := false;
  for u: trk_t do
    trk[t].row[u] := false;
  end;
  trk[t].hold := false;
end;

procedure clear_line(l: line_t);
begin
  lines[l].state := L_FREE;
  for b: byte_t do
    lines[l].span[b] := false;
    lines[l].strobe[b] := false;
    lines[l].sel[b] := false;
  end;
  undefine lines[l].slot_a;
  undefine lines[l].slot_b;
  lines[l].commit_ok := false;
  lines[l].lock := false;
  lines[l].rack_due := false;
end;

-- The refill writes every visible byte, so a line that asks again has none.
procedure forget_visible(l: line_t);
begin
  for b: byte_t do
    if lines[l].sel[b] then
      undefine lines[l].slot_b[b];
    else
      undefine lines[l].slot_a[b];
    end;
  end;
end;

procedure clear_snoop();
begin
  snoop_stage := S_IDLE;
  undefine snoop_line;
  undefine snoop_owned;
  undefine snoop_wb_issued;
  undefine snoop_dirty;
  undefine snoop_data;
end;

-- START STATE
procedure reset_all();
begin
  for l: line_t do
    clear_line(l);
    for b: byte_t do
      visible[l][b] := 0;
    end;
  end;
  for t: trk_t do
    clear_entry(t);
  end;
  for p: port_t do
    issued[p] := 0;
    for r: piece_t do
      committed[p][r] := false;
    end;
    for b: burst_t do
      b_live[p][b] := burst_size(p, b);
    end;
    b_sent[p] := 0;
  end;
  undefine first_line;
  two_ready := false;
  clear_snoop();
end;

startstate
begin
  reset_all();
end;

-- ONE CLOCK CYCLE
-- place: port offering a piece (NUM_PORTS for none); data: port whose next
-- data word arrives; snoop_on, snoop_at: AC handshake and its line;
-- event_kind: none, fill end, or eviction step (close decision, WriteBack
-- taken by the engine, or B) on event_line; late: the younger of two pieces
-- of a port that can commit goes first.
procedure clock_cycle(place: 0..NUM_PORTS; place_line: line_t; place_span: 1..3;
                      data: 0..NUM_PORTS; snoop_on: boolean; snoop_at: line_t;
                      event_kind: 0..2; event_line: line_t; late: boolean);
var old_lines: array[line_t] of line_t_rec;
var old_trk: array[trk_t] of trk_rec;
var old_visible: array[line_t] of line_data_t;
var retire: array[port_t] of boolean;
var retire_idx: array[port_t] of trk_t;
var retiring: array[trk_t] of boolean;
var commit_now: array[line_t] of boolean;
var m: byte_mask_t;
var l: line_t;
var t: trk_t;
var q: piece_t;
var old_live: array[port_t] of array[burst_t] of seq_t;
var st: line_e;
var placed: boolean;
var fill_line: boolean;
var evict_line: boolean;
var wb_take: boolean;
var wb_resp: boolean;
var lookup: boolean;
var take: boolean;
var steal: boolean;
var given: boolean;
var given_line: line_t;
begin
  old_lines := lines;
  old_trk := trk;
  old_visible := visible;
  old_live := b_live;
  lookup := snoop_stage = S_LOOKUP;
  given := false;

  -- RETIRE, UP TO ONE PER PORT
  for u: trk_t do
    retiring[u] := false;
  end;
  for k: line_t do
    commit_now[k] := false;
  end;
  for p: port_t do
    retire[p] := any_retire(p);
    if retire[p] then
      retire_idx[p] := pick_retire(p, late);
      retiring[retire_idx[p]] := true;
      commit_now[old_trk[retire_idx[p]].line] := true;
    else
      undefine retire_idx[p];
    end;
  end;

  -- B RESPONSES IN AW ORDER
  -- The head entry answers the cycle after its live count reaches zero.
  -- BREADY stays high, because no decision of the model reads the B queue.
  for p: port_t do
    if b_sent[p] < burst_limit(p) then
      if old_live[p][b_sent[p] + 1] = 0 then
        for r: piece_t do
          if r <= piece_limit(p) & burst_of(p, r) = b_sent[p] + 1 then
            assert committed[p][r] "B sent before every piece of its burst retired";
          end;
        end;
        b_sent[p] := b_sent[p] + 1;
      end;
    end;
  end;

  -- EVENT DECODE
  fill_line := event_kind = 1;
  evict_line := event_kind = 2;
  l := event_line;
  wb_take := evict_line & old_lines[l].state = L_CLOSING &
             !(FREEZE_WRITES & lookup);
  wb_resp := evict_line & old_lines[l].state = L_EVICTING;

  -- AC CAPTURE ON FLOP STATE
  -- Every class comes from the state before the edge, except that a
  -- WriteBack taken in this cycle counts as issued, a B in this cycle
  -- releases the line, and the dirty bit includes this cycle's commits.
  if snoop_on then
    st := old_lines[snoop_at].state;
    snoop_line := snoop_at;
    snoop_owned := (st = L_OWNED | st = L_CLOSING) & !(wb_take & l = snoop_at);
    snoop_dirty := image_dirty(old_visible[snoop_at]) |
                   (DIRTY_WITH_COMMITS & commit_now[snoop_at]);
    snoop_wb_issued := ((st = L_EVICTING & !(wb_resp & l = snoop_at)) |
                        (st = L_CLOSING & wb_take & l = snoop_at)) &
                       image_dirty(old_visible[snoop_at]);
  end;

  -- ALLOCATION ON FLOP STATE
  placed := false;
  if place != NUM_PORTS & free_trk() then
    m := span_mask(place_span);
    st := old_lines[place_line].state;
    if st = L_FREE |
       ((st = L_REQUESTING | st = L_OWNED | st = L_LOST) & !span_meets(place_line, m)) then
      placed := true;
    end;
  end;

  -- DATA WORD INTO THE PENDING SLOT
  if data != NUM_PORTS then
    for u: trk_t do
      if data_next(data, u) then
        t := u;
      end;
    end;
    for b: byte_t do
      if old_trk[t].span[b] then
        if old_lines[old_trk[t].line].sel[b] then
          lines[old_trk[t].line].slot_a[b] := tag(old_trk[t].port, old_trk[t].seq);
        else
          lines[old_trk[t].line].slot_b[b] := tag(old_trk[t].port, old_trk[t].seq);
        end;
        lines[old_trk[t].line].strobe[b] := true;
      end;
    end;
    trk[t].data_done := true;
  end;

  -- COMMIT AND DROP OF RETIRING ENTRIES
  for p: port_t do
    if retire[p] then
      t := retire_idx[p];
      q := old_trk[t].seq;
      assert old_lines[old_trk[t].line].state = L_OWNED & !old_lines[old_trk[t].line].lock
        "commit on a line not owned";
      assert !(lookup & snoop_line = old_trk[t].line)
        "commit after the AC handshake and before the snoop completes";
      assert !committed[p][q] "piece commits twice";
      assert older_bursts_done(p, q) "piece commits before an older burst";
      committed[p][q] := true;
      b_live[p][burst_of(p, q)] := b_live[p][burst_of(p, q)] - 1;
      for b: byte_t do
        if old_trk[t].span[b] then
          if old_lines[old_trk[t].line].strobe[b] then
            lines[old_trk[t].line].sel[b] := !old_lines[old_trk[t].line].sel[b];
            visible[old_trk[t].line][b] := tag(p, q);

            -- the old visible byte is dead once the select flips
            if old_lines[old_trk[t].line].sel[b] then
              undefine lines[old_trk[t].line].slot_b[b];
            else
              undefine lines[old_trk[t].line].slot_a[b];
            end;
          end;
          lines[old_trk[t].line].span[b] := false;
          lines[old_trk[t].line].strobe[b] := false;
        end;
      end;
      clear_entry(t);
      for u: trk_t do
        trk[u].row[t] := false;
      end;
    end;
  end;

  -- CD DATA AND UNLOCK, THE CYCLE AFTER THE LOOKUP
  -- CR and the last CD word are taken in this cycle, which ends the lock.
  if snoop_stage = S_DATA then
    if snoop_data then
      for b: byte_t do
        assert read_byte(snoop_line, b, false) = visible[snoop_line][b]
          "snoop data differ from committed image";
      end;
    end;
    lines[snoop_line].lock := false;
    if lines[snoop_line].state = L_LOST then
      lines[snoop_line].state := L_REQUESTING;
      forget_visible(snoop_line);
    elsif lines[snoop_line].state = L_SNOOPED then
      lines[snoop_line].state := L_FREE;
    end;
    clear_snoop();
  end;

  -- LOOKUP ON THE CAPTURED CLASSES
  -- The take is decided on the capture, but the steal also needs the line
  -- to read as owned now, as in the line buffer.
  take := false;
  steal := false;
  if lookup then
    take := snoop_owned | snoop_wb_issued;
    st := old_lines[snoop_line].state;
    steal := snoop_owned &
             (st = L_OWNED | (st = L_CLOSING & !(wb_take & l = snoop_line)));
    if take then
      assert hold_clear(snoop_line) "snoop finds an entry that RACK waits for";
      assert !old_lines[snoop_line].rack_due "snoop reaches a line before RACK";
      assert snoop_dirty = image_dirty(old_visible[snoop_line]) | !snoop_owned
        "PassDirty differs from the line image at the take";
      lines[snoop_line].lock := true;
    end;
    if snoop_owned then
      assert steal "snoop answers owned but leaves the line held";
    end;
    if steal then
      if line_live(snoop_line) | (PLACE_BYPASS & placed & place_line = snoop_line) then
        lines[snoop_line].state := L_LOST;
      else
        lines[snoop_line].state := L_SNOOPED;
      end;
    end;
    given := !snoop_wb_issued;
    given_line := snoop_line;
    snoop_data := take & snoop_dirty;
    snoop_stage := S_DATA;
    undefine snoop_owned;
    undefine snoop_wb_issued;
    undefine snoop_dirty;
  end;

  -- FILL END AND EVICTION STEPS
  -- A fill that ends in the handshake cycle had its last R beat before the
  -- AC, and the interconnect sends no snoop to the line before RACK.
  if fill_line then
    if old_lines[l].state = L_REQUESTING & !(snoop_on & snoop_at = l) then
      lines[l].state := L_OWNED;
      if given then
        if given_line = l then
          given := false;
        end;
      end;
      -- the fill writes every visible byte with the value held elsewhere
      for b: byte_t do
        if old_lines[l].sel[b] then
          lines[l].slot_b[b] := visible[l][b];
        else
          lines[l].slot_a[b] := visible[l][b];
        end;
      end;
      lines[l].rack_due := true;
      for u: trk_t do
        trk[u].hold := RACK_HOLD & trk[u].valid & trk[u].line = l &
                       trk[u].data_done & row_clear(u) & !retiring[u];
      end;
    end;
  elsif evict_line then
    if old_lines[l].state = L_OWNED & !line_live(l) & !old_lines[l].rack_due &
       !(lookup & steal & snoop_line = l) &
       !(PLACE_BYPASS & placed & place_line = l) then
      lines[l].state := L_CLOSING;
    elsif wb_take & !(steal & snoop_line = l) then
      lines[l].state := L_EVICTING;
    elsif wb_resp then
      if lines[l].lock then
        lines[l].state := L_SNOOPED;
      else
        lines[l].state := L_FREE;
      end;
    end;
  end;

  -- RACK
  for k: line_t do
    if old_lines[k].rack_due then
      for u: trk_t do
        if retiring[u] then
          trk[u].hold := false;
        end;
      end;
      if hold_clear(k) then
        lines[k].rack_due := false;
      end;
    end;
  end;

  -- PLACEMENT WRITES THE ENTRY AT THE EDGE
  if placed then
    t := first_free();
    issued[place] := issued[place] + 1;
    q := issued[place];
    trk[t].valid := true;
    trk[t].port := place;
    trk[t].seq := q;
    trk[t].line := place_line;
    trk[t].span := m;
    trk[t].data_done := false;
    trk[t].hold := false;

    -- pieces of the own burst stay out of the row
    for u: trk_t do
      trk[t].row[u] := old_trk[u].valid & old_trk[u].port = place &
                       burst_of(place, old_trk[u].seq) != burst_of(place, q) &
                       !(ALLOC_RETIRE_BYPASS & retiring[u]);
    end;
    if first_of_two(place, q) then
      first_line := place_line;
    elsif second_piece(place, q) then
      undefine first_line;
    end;
    for b: byte_t do
      if m[b] then
        lines[place_line].span[b] := true;
      end;
    end;
    if old_lines[place_line].state = L_FREE & lines[place_line].state = L_FREE then
      lines[place_line].state := L_REQUESTING;
    end;
  end;

  -- AC HANDSHAKE
  if snoop_on then
    snoop_stage := S_LOOKUP;
  end;

  -- SNOOPER OWNS THE LINE
  -- An answer other than an issued WriteBack hands the line to the snooper,
  -- unless a fill ordered after the snoop lands in the lookup cycle. Only a
  -- fill makes a line held again, so checking the edge of the lookup is
  -- enough.
  if given then
    st := lines[given_line].state;
    assert !(st = L_OWNED | st = L_CLOSING | (st = L_EVICTING & image_dirty(visible[given_line])))
      "the bridge keeps a line given to the snooper";
  end;

  -- COMMIT_OK FLOP
  -- The freeze holds it low for every line in the lookup cycle.
  for k: line_t do
    if FREEZE_COMMITS & snoop_on then
      lines[k].commit_ok := false;
    elsif COMMIT_OK_NEXT then
      lines[k].commit_ok := lines[k].state = L_OWNED & !lines[k].lock;
    else
      lines[k].commit_ok := old_lines[k].state = L_OWNED & !old_lines[k].lock;
    end;
  end;

  -- A FREE LINE FORGETS ITS DATA
  for k: line_t do
    if lines[k].state = L_FREE & !line_live(k) then
      clear_line(k);
    end;
  end;

  two_ready := retire_choice();
end;

-- INPUTS OF A CYCLE
-- One ruleset for each mix of idle and busy inputs gives every cycle exactly
-- one rule instance. A stalled piece and a step that changes nothing are left
-- out, because the idle input gives the same cycle. An idle input takes the
-- line of a busy one and never reads it.
ruleset data: 0..NUM_PORTS; any_line: line_t; late: boolean do
  rule "quiet cycle"
    (!late | two_ready) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(NUM_PORTS, any_line, 1, data, false, any_line, 0, any_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; place: port_t; place_line: line_t; place_span: 1..3;
        late: boolean do
  rule "piece"
    (!late | two_ready) &
    issued[place] < piece_limit(place) &
    place_fits(place_line, place_span) &
    span_legal(place, place_line, place_span) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(place, place_line, place_span, data, false, place_line, 0, place_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; snoop_at: line_t; late: boolean do
  rule "snoop"
    (!late | two_ready) &
    snoop_stage = S_IDLE &
    !lines[snoop_at].rack_due &
    data_waiting(data)
  ==>
  begin
    clock_cycle(NUM_PORTS, snoop_at, 1, data, true, snoop_at, 0, snoop_at, late);
  end;
end;

ruleset data: 0..NUM_PORTS; event_kind: 1..2; event_line: line_t; late: boolean do
  rule "line event"
    (!late | two_ready) &
    event_acts(event_kind, event_line) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(NUM_PORTS, event_line, 1, data, false, event_line, event_kind, event_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; place: port_t; place_line: line_t; place_span: 1..3;
        snoop_at: line_t; late: boolean do
  rule "piece and snoop"
    (!late | two_ready) &
    snoop_stage = S_IDLE &
    !lines[snoop_at].rack_due &
    issued[place] < piece_limit(place) &
    place_fits(place_line, place_span) &
    span_legal(place, place_line, place_span) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(place, place_line, place_span, data, true, snoop_at, 0, place_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; place: port_t; place_line: line_t; place_span: 1..3;
        event_kind: 1..2; event_line: line_t; late: boolean do
  rule "piece and line event"
    (!late | two_ready) &
    issued[place] < piece_limit(place) &
    place_fits(place_line, place_span) &
    span_legal(place, place_line, place_span) &
    event_acts(event_kind, event_line) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(place, place_line, place_span, data, false, place_line, event_kind, event_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; snoop_at: line_t; event_kind: 1..2; event_line: line_t;
        late: boolean do
  rule "snoop and line event"
    (!late | two_ready) &
    snoop_stage = S_IDLE &
    !lines[snoop_at].rack_due &
    !(event_kind = 1 & event_line = snoop_at) &
    event_acts(event_kind, event_line) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(NUM_PORTS, snoop_at, 1, data, true, snoop_at, event_kind, event_line, late);
  end;
end;

ruleset data: 0..NUM_PORTS; place: port_t; place_line: line_t; place_span: 1..3;
        snoop_at: line_t; event_kind: 1..2; event_line: line_t; late: boolean do
  rule "piece, snoop and line event"
    (!late | two_ready) &
    snoop_stage = S_IDLE &
    !lines[snoop_at].rack_due &
    !(event_kind = 1 & event_line = snoop_at) &
    issued[place] < piece_limit(place) &
    place_fits(place_line, place_span) &
    span_legal(place, place_line, place_span) &
    event_acts(event_kind, event_line) &
    data_waiting(data)
  ==>
  begin
    clock_cycle(place, place_line, place_span, data, true, snoop_at, event_kind, event_line, late);
  end;
end;

-- PROPERTIES
invariant "uncommitted bytes stay out of the visible image"
  forall l: line_t do forall b: byte_t do
    (lines[l].state = L_OWNED | lines[l].state = L_CLOSING) & !lines[l].lock ->
      read_byte(l, b, false) = visible[l][b]
  endforall endforall;

invariant "pending bytes belong to a live entry"
  forall l: line_t do forall b: byte_t do
    lines[l].strobe[b] -> lines[l].span[b]
  endforall endforall;

invariant "held lines never take new pieces while closing"
  forall t: trk_t do
    trk[t].valid -> (lines[trk[t].line].state != L_CLOSING &
                     lines[trk[t].line].state != L_EVICTING &
                     lines[trk[t].line].state != L_SNOOPED)
  endforall;

liveness "every piece commits and every burst gets its B"
  all_done();

-- A finished run starts again, so only an unfinished run can stall.
rule "finished run restarts"
  all_done() & snoop_stage = S_IDLE &
  (forall l: line_t do lines[l].state = L_FREE endforall)
==>
begin
  reset_all();
end;
