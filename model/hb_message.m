-- SIZES AND OPTIONS
const
  NUM_STREAMS: 2;
  NUM_LINES: 4;
  MAX_WRITES: 2;         -- pieces one stream may issue in a run
  RUN_WRITES: 3;         -- pieces both streams issue in a run
  MAX_AGENT_OPS: 1;      -- CPU and third-party requests that reach the interconnect
  RACK_HOLD: true;
  CANCEL_CLOSING: true;
  ALLOW_OWN_ERROR: true;
  THIRD_PARTY_READS: false;  -- ReadOnce and CleanInvalid snoops

type
  stream_t: scalarset(NUM_STREAMS);
  line_t: scalarset(NUM_LINES);
  seq_t: 1..MAX_WRITES;
  value_t: 0..MAX_WRITES;
  count_t: 0..RUN_WRITES;
  ops_t: 0..MAX_AGENT_OPS;

  -- Line contents: the last write of each stream that reached its bytes,
  -- plus one CPU-owned bit that CPU stores flip.
  data_t: record
    field: array[stream_t] of value_t;
    cpu: boolean;
  end;

  write_e: enum {W_IDLE, W_PLACED, W_DATA, W_COMMITTED, W_DROPPED};
  write_t: record
    state: write_e;
    line: line_t;
    full: boolean;
  end;

  bridge_e: enum {BL_FREE, BL_REQUESTING, BL_OWNED, BL_LOST, BL_CLOSING, BL_EVICTING};
  own_e: enum {OWN_READ_UNIQUE, OWN_MAKE_UNIQUE};
  bridge_line_t: record
    state: bridge_e;
    op: own_e;
    issued: boolean;
    image: data_t;
    image_valid: boolean;  -- low from a MakeUnique answer until its write commits
    dirty: boolean;
    hold: array[stream_t] of value_t;  -- writes that must commit before RACK, 0 for none
    rack_due: boolean;
  end;

  cpu_e: enum {CPU_I, CPU_S, CPU_UC, CPU_UD};
  cpu_line_t: record
    state: cpu_e;
    copy: data_t;
  end;

  snoop_e: enum {SNP_NONE, SNP_READ_ONCE, SNP_READ_SHARED, SNP_READ_UNIQUE,
                 SNP_CLEAN_INVALID, SNP_MAKE_INVALID};
  cr_t: record
    valid: boolean;
    data_transfer: boolean;
    pass_dirty: boolean;
    is_shared: boolean;
    data: data_t;
  end;

  resp_t: record
    valid: boolean;
    err: boolean;
    has_data: boolean;
    pass_dirty: boolean;
    data: data_t;
  end;

  wb_e: enum {WB_NONE, WB_WRITE_BACK, WB_EVICT};
  wb_t: record
    op: wb_e;
    data: data_t;
  end;

  ic_e: enum {IC_IDLE, IC_BRIDGE_RACK, IC_AGENT_CR, IC_AGENT_WB};
  ic_line_t: record
    state: ic_e;
    snoop: snoop_e;          -- request being served for an agent
    bridge_unique: boolean;  -- interconnect view: the bridge holds the line Unique
  end;

var
  writes: array[stream_t] of array[seq_t] of write_t;
  issued: array[stream_t] of value_t;
  joined: array[stream_t] of boolean;  -- the second piece belongs to the first burst
  bridge: array[line_t] of bridge_line_t;
  cpu: array[line_t] of cpu_line_t;
  memory: array[line_t] of data_t;
  visible: array[line_t] of data_t;  -- committed value every reader must see
  ic: array[line_t] of ic_line_t;
  own_req: array[line_t] of own_e;
  own_req_valid: array[line_t] of boolean;
  own_resp: array[line_t] of resp_t;
  rack: array[line_t] of boolean;
  wb: array[line_t] of wb_t;
  wb_resp: array[line_t] of boolean;
  ac: array[line_t] of snoop_e;
  cr: array[line_t] of cr_t;
  agent_ops: ops_t;

-- HELPERS
function run_issued(): count_t;
var
  total: count_t;
begin
  total := 0;
  for s: stream_t do
    total := total + issued[s];
  end;
  return total;
end;

function live(w: write_t): boolean;
begin
  return w.state = W_PLACED | w.state = W_DATA;
end;

-- Pieces of one burst do not wait for each other.
function older_burst(s: stream_t; j: seq_t; k: seq_t): boolean;
begin
  return j < k & !joined[s];
end;

function older_done(s: stream_t; k: seq_t): boolean;
begin
  for j: seq_t do
    if older_burst(s, j, k) & writes[s][j].state != W_COMMITTED then
      return false;
    end;
  end;
  return true;
end;

function stream_dropped(s: stream_t): boolean;
begin
  for j: seq_t do
    if writes[s][j].state = W_DROPPED then
      return true;
    end;
  end;
  return false;
end;

function older_dropped(s: stream_t; k: seq_t): boolean;
begin
  for j: seq_t do
    if older_burst(s, j, k) & writes[s][j].state = W_DROPPED then
      return true;
    end;
  end;
  return false;
end;

function run_done(): boolean;
begin
  for s: stream_t do
    for k: seq_t do
      if live(writes[s][k]) then
        return false;
      end;
    end;
  end;
  return run_issued() = RUN_WRITES;
end;

function line_has_live(l: line_t): boolean;
begin
  for s: stream_t do
    for k: seq_t do
      if live(writes[s][k]) & writes[s][k].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A new piece may merge unless its span meets uncommitted bytes of a live write.
function span_free(l: line_t; s: stream_t; full: boolean): boolean;
begin
  for t: stream_t do
    for k: seq_t do
      if live(writes[t][k]) & writes[t][k].line = l then
        if full | writes[t][k].full | t = s then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function held(l: line_t): boolean;
begin
  return bridge[l].state = BL_OWNED | bridge[l].state = BL_CLOSING;
end;

function hold_clear(l: line_t): boolean;
begin
  for s: stream_t do
    if bridge[l].hold[s] != 0 then
      return false;
    end;
  end;
  return true;
end;

function line_quiet(l: line_t): boolean;
begin
  return ic[l].state = IC_IDLE & ac[l] = SNP_NONE & !cr[l].valid &
         !own_req_valid[l] & !own_resp[l].valid & !rack[l] &
         wb[l].op = WB_NONE & !wb_resp[l];
end;

procedure clear_data(var d: data_t);
begin
  for s: stream_t do
    d.field[s] := 0;
  end;
  d.cpu := false;
end;

procedure free_line(l: line_t);
begin
  bridge[l].state := BL_FREE;
  undefine bridge[l].op;
  undefine bridge[l].issued;
  undefine bridge[l].image;
  undefine bridge[l].image_valid;
  undefine bridge[l].dirty;
  undefine bridge[l].hold;
  bridge[l].rack_due := false;
end;

procedure retire_write(s: stream_t; k: seq_t; state: write_e);
begin
  writes[s][k].state := state;
  undefine writes[s][k].line;
  undefine writes[s][k].full;
end;

-- Drop every live write of the line, then every write of a younger burst of
-- a stream behind a dropped one.
procedure drop_line(l: line_t);
begin
  for s: stream_t do
    for k: seq_t do
      if live(writes[s][k]) & writes[s][k].line = l then
        retire_write(s, k, W_DROPPED);
      end;
    end;
  end;
  for s: stream_t do
    for k: seq_t do
      if live(writes[s][k]) & older_dropped(s, k) then
        retire_write(s, k, W_DROPPED);
      end;
    end;
  end;
end;

procedure send_cr(l: line_t; data: boolean; dirty: boolean; shared: boolean);
begin
  cr[l].valid := true;
  cr[l].data_transfer := data;
  cr[l].pass_dirty := dirty;
  cr[l].is_shared := shared;
  if data then
    cr[l].data := bridge[l].image;
  else
    undefine cr[l].data;
  end;
end;

procedure clear_cr(l: line_t);
begin
  undefine cr[l];
  cr[l].valid := false;
end;

procedure clear_resp(l: line_t);
begin
  undefine own_resp[l];
  own_resp[l].valid := false;
end;

procedure agent_done(l: line_t);
begin
  ic[l].state := IC_IDLE;
  undefine ic[l].snoop;
end;

-- START STATE
procedure reset_all();
begin
  for s: stream_t do
    issued[s] := 0;
    joined[s] := false;
    for k: seq_t do
      retire_write(s, k, W_IDLE);
    end;
  end;
  for l: line_t do
    free_line(l);
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
    clear_data(memory[l]);
    clear_data(visible[l]);
    agent_done(l);
    ic[l].bridge_unique := false;
    undefine own_req[l];
    own_req_valid[l] := false;
    clear_resp(l);
    rack[l] := false;
    wb[l].op := WB_NONE;
    undefine wb[l].data;
    wb_resp[l] := false;
    ac[l] := SNP_NONE;
    clear_cr(l);
  end;
  agent_ops := 0;
end;

startstate
begin
  reset_all();
end;

-- DEVICE WRITES
-- A second piece that joins the burst of the first lies in another line.
-- The link only matters while the first piece is live, so it is not offered
-- otherwise and is forgotten when that piece commits.
ruleset s: stream_t; l: line_t; f: boolean; joins: boolean do
  rule "device places a write"
    issued[s] < MAX_WRITES & run_issued() < RUN_WRITES &
    (!joins | (issued[s] = 1 & live(writes[s][1]) & writes[s][1].line != l)) &
    (stream_dropped(s) |
     bridge[l].state = BL_FREE |
     ((bridge[l].state = BL_REQUESTING | bridge[l].state = BL_OWNED |
       bridge[l].state = BL_LOST) & span_free(l, s, f)))
  ==>
  var k: seq_t;
  begin
    k := issued[s] + 1;
    issued[s] := k;
    joined[s] := joins;
    if stream_dropped(s) then
      writes[s][k].state := W_DROPPED;
    else
      writes[s][k].line := l;
      writes[s][k].full := f;
      writes[s][k].state := W_DATA;
      if bridge[l].state = BL_FREE then
        bridge[l].state := BL_REQUESTING;
        bridge[l].issued := false;
        if f & older_done(s, k) then
          bridge[l].op := OWN_MAKE_UNIQUE;
        else
          bridge[l].op := OWN_READ_UNIQUE;
        end;
      end;
    end;
  end;
end;

ruleset s: stream_t; k: seq_t do
  rule "write commits"
    writes[s][k].state = W_DATA & older_done(s, k) &
    bridge[writes[s][k].line].state = BL_OWNED
  ==>
  var l: line_t;
  begin
    l := writes[s][k].line;
    if bridge[l].image_valid then
      assert bridge[l].image = visible[l] "committed image differs from visible value";
    else
      assert writes[s][k].full "MakeUnique line commits a partial write first";
    end;
    assert !older_dropped(s, k) "write commits behind a dropped write";
    if writes[s][k].full then
      clear_data(bridge[l].image);
      clear_data(visible[l]);
    end;
    bridge[l].image.field[s] := k;
    visible[l].field[s] := k;
    bridge[l].image_valid := true;
    bridge[l].dirty := true;
    retire_write(s, k, W_COMMITTED);
    if k = 1 then
      joined[s] := false;
    end;
    if bridge[l].hold[s] = k then
      bridge[l].hold[s] := 0;
    end;
  end;
end;

-- BRIDGE OWNERSHIP REQUESTS
ruleset l: line_t do
  rule "bridge issues ReadUnique"
    bridge[l].state = BL_REQUESTING & !bridge[l].issued &
    bridge[l].op = OWN_READ_UNIQUE
  ==>
  begin
    bridge[l].issued := true;
    own_req[l] := OWN_READ_UNIQUE;
    own_req_valid[l] := true;
  end;

  -- MakeUnique goes out once the stream head's full-line data are complete.
  rule "bridge issues MakeUnique"
    bridge[l].state = BL_REQUESTING & !bridge[l].issued &
    bridge[l].op = OWN_MAKE_UNIQUE &
    exists s: stream_t do exists k: seq_t do
      writes[s][k].state = W_DATA & writes[s][k].line = l & writes[s][k].full
    endexists endexists
  ==>
  begin
    bridge[l].issued := true;
    own_req[l] := OWN_MAKE_UNIQUE;
    own_req_valid[l] := true;
  end;

  rule "bridge takes ownership response"
    own_resp[l].valid
  ==>
  begin
    assert bridge[l].state = BL_REQUESTING & bridge[l].issued "unexpected ownership response";
    if own_resp[l].err then
      drop_line(l);
      free_line(l);
      rack[l] := true;
    else
      bridge[l].state := BL_OWNED;
      undefine bridge[l].op;
      undefine bridge[l].issued;
      if own_resp[l].has_data then
        bridge[l].image := own_resp[l].data;
        bridge[l].image_valid := true;
        bridge[l].dirty := own_resp[l].pass_dirty;
      else
        undefine bridge[l].image;
        bridge[l].image_valid := false;
        bridge[l].dirty := false;
      end;
      for s: stream_t do
        bridge[l].hold[s] := 0;
        if RACK_HOLD then
          for k: seq_t do
            if writes[s][k].state = W_DATA & writes[s][k].line = l & older_done(s, k) then
              bridge[l].hold[s] := k;
            end;
          end;
        end;
      end;
      bridge[l].rack_due := true;
    end;
    clear_resp(l);
  end;

  rule "bridge sends RACK"
    bridge[l].rack_due & hold_clear(l)
  ==>
  begin
    bridge[l].rack_due := false;
    rack[l] := true;
  end;

  rule "lost line requests again"
    bridge[l].state = BL_LOST
  ==>
  begin
    bridge[l].state := BL_REQUESTING;
    bridge[l].op := OWN_READ_UNIQUE;
    bridge[l].issued := false;
    undefine bridge[l].image;
    undefine bridge[l].image_valid;
    undefine bridge[l].dirty;
  end;

-- BRIDGE EVICTION
  rule "bridge closes a committed line"
    bridge[l].state = BL_OWNED & !bridge[l].rack_due & !line_has_live(l)
  ==>
  begin
    bridge[l].state := BL_CLOSING;
  end;

  rule "engine issues WriteBack or Evict"
    bridge[l].state = BL_CLOSING
  ==>
  begin
    assert ic[l].bridge_unique "WriteBack from a line the bridge does not hold Unique";
    bridge[l].state := BL_EVICTING;
    if bridge[l].dirty then
      wb[l].op := WB_WRITE_BACK;
      wb[l].data := bridge[l].image;
    else
      wb[l].op := WB_EVICT;
      undefine wb[l].data;
    end;
  end;

  rule "bridge takes B"
    wb_resp[l]
  ==>
  begin
    assert bridge[l].state = BL_EVICTING "unexpected B";
    wb_resp[l] := false;
    free_line(l);
  end;

-- BRIDGE SNOOP RESPONSE
  rule "bridge answers snoop"
    ac[l] != SNP_NONE & !cr[l].valid
  ==>
  begin
    switch bridge[l].state
    case BL_FREE, BL_REQUESTING, BL_LOST:
      send_cr(l, false, false, false);
    case BL_OWNED, BL_CLOSING:
      assert bridge[l].image_valid "snoop reaches a MakeUnique line before its commit";
      assert hold_clear(l) "snoop reaches a line before its held writes commit";
      if ac[l] = SNP_READ_ONCE then
        send_cr(l, bridge[l].dirty, false, true);
      elsif ac[l] = SNP_MAKE_INVALID then
        send_cr(l, false, false, false);
      else
        send_cr(l, bridge[l].dirty, bridge[l].dirty, false);
      end;
      if ac[l] != SNP_READ_ONCE then
        if line_has_live(l) then
          bridge[l].state := BL_LOST;
          undefine bridge[l].issued;
          undefine bridge[l].image;
          undefine bridge[l].image_valid;
          undefine bridge[l].dirty;
        elsif bridge[l].state = BL_CLOSING & !CANCEL_CLOSING then
          bridge[l].dirty := false;
        else
          free_line(l);
        end;
      end;
    case BL_EVICTING:
      -- WriteBack in progress: the data go out, the dirty duty stays with it.
      send_cr(l, true, false, true);
    endswitch;
    ac[l] := SNP_NONE;
  end;
end;

-- INTERCONNECT
ruleset l: line_t do
  rule "interconnect serves bridge ownership request"
    own_req_valid[l] & ic[l].state = IC_IDLE
  ==>
  begin
    own_req_valid[l] := false;
    own_resp[l].valid := true;
    own_resp[l].err := false;
    own_resp[l].pass_dirty := false;
    if own_req[l] = OWN_READ_UNIQUE then
      own_resp[l].has_data := true;
      if cpu[l].state = CPU_UD then
        own_resp[l].data := cpu[l].copy;
        own_resp[l].pass_dirty := true;
      elsif cpu[l].state != CPU_I then
        own_resp[l].data := cpu[l].copy;
      else
        own_resp[l].data := memory[l];
      end;
    else
      own_resp[l].has_data := false;
      undefine own_resp[l].data;
    end;
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
    ic[l].state := IC_BRIDGE_RACK;
    ic[l].bridge_unique := true;
    undefine own_req[l];
  end;

  rule "interconnect refuses bridge ownership request"
    ALLOW_OWN_ERROR & own_req_valid[l] & ic[l].state = IC_IDLE
  ==>
  begin
    own_req_valid[l] := false;
    undefine own_req[l];
    own_resp[l].valid := true;
    own_resp[l].err := true;
    ic[l].state := IC_BRIDGE_RACK;
  end;

  rule "interconnect takes RACK"
    rack[l]
  ==>
  begin
    assert ic[l].state = IC_BRIDGE_RACK "unexpected RACK";
    rack[l] := false;
    agent_done(l);
  end;

  -- A WriteBack is not serialized behind the line's other transactions.
  rule "interconnect takes WriteBack or Evict"
    wb[l].op != WB_NONE
  ==>
  begin
    if wb[l].op = WB_WRITE_BACK then
      memory[l] := wb[l].data;
    end;
    wb[l].op := WB_NONE;
    undefine wb[l].data;
    ic[l].bridge_unique := false;
    wb_resp[l] := true;
  end;

  rule "CPU issues ReadShared"
    cpu[l].state = CPU_I & ic[l].state = IC_IDLE & agent_ops < MAX_AGENT_OPS
  ==>
  begin
    agent_ops := agent_ops + 1;
    ic[l].state := IC_AGENT_CR;
    ic[l].snoop := SNP_READ_SHARED;
    ac[l] := SNP_READ_SHARED;
  end;

  rule "CPU issues ReadUnique"
    (cpu[l].state = CPU_I | cpu[l].state = CPU_S) & ic[l].state = IC_IDLE &
    agent_ops < MAX_AGENT_OPS
  ==>
  begin
    agent_ops := agent_ops + 1;
    ic[l].state := IC_AGENT_CR;
    ic[l].snoop := SNP_READ_UNIQUE;
    ac[l] := SNP_READ_UNIQUE;
  end;

  rule "CPU stores"
    cpu[l].state = CPU_UC | cpu[l].state = CPU_UD
  ==>
  begin
    cpu[l].state := CPU_UD;
    cpu[l].copy.cpu := !cpu[l].copy.cpu;
    visible[l].cpu := !visible[l].cpu;
  end;

  rule "CPU drops a clean line"
    cpu[l].state = CPU_S | cpu[l].state = CPU_UC
  ==>
  begin
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
  end;

  rule "CPU writes back a dirty line"
    cpu[l].state = CPU_UD & ic[l].state = IC_IDLE
  ==>
  begin
    memory[l] := cpu[l].copy;
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
  end;

  rule "third party issues ReadOnce"
    THIRD_PARTY_READS & ic[l].state = IC_IDLE & agent_ops < MAX_AGENT_OPS
  ==>
  begin
    agent_ops := agent_ops + 1;
    ic[l].state := IC_AGENT_CR;
    ic[l].snoop := SNP_READ_ONCE;
    ac[l] := SNP_READ_ONCE;
  end;

  rule "third party issues CleanInvalid"
    THIRD_PARTY_READS & ic[l].state = IC_IDLE & agent_ops < MAX_AGENT_OPS
  ==>
  begin
    agent_ops := agent_ops + 1;
    if cpu[l].state = CPU_UD then
      memory[l] := cpu[l].copy;
    end;
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
    ic[l].state := IC_AGENT_CR;
    ic[l].snoop := SNP_CLEAN_INVALID;
    ac[l] := SNP_CLEAN_INVALID;
  end;

  rule "third party issues MakeInvalid"
    ic[l].state = IC_IDLE & agent_ops < MAX_AGENT_OPS
  ==>
  begin
    agent_ops := agent_ops + 1;
    cpu[l].state := CPU_I;
    undefine cpu[l].copy;
    ic[l].state := IC_AGENT_CR;
    ic[l].snoop := SNP_MAKE_INVALID;
    ac[l] := SNP_MAKE_INVALID;
  end;

  rule "interconnect takes snoop response"
    cr[l].valid & ic[l].state = IC_AGENT_CR
  ==>
  begin
    if ic[l].snoop != SNP_READ_ONCE & !cr[l].is_shared then
      ic[l].bridge_unique := false;
    end;
    switch ic[l].snoop
    case SNP_READ_SHARED, SNP_READ_UNIQUE:
      if cr[l].is_shared & ic[l].snoop = SNP_READ_UNIQUE then
        ic[l].state := IC_AGENT_WB;
      else
        if cr[l].data_transfer then
          cpu[l].copy := cr[l].data;
        else
          cpu[l].copy := memory[l];
        end;
        if cr[l].pass_dirty then
          cpu[l].state := CPU_UD;
        elsif cr[l].is_shared then
          cpu[l].state := CPU_S;
        else
          cpu[l].state := CPU_UC;
        end;
        agent_done(l);
      end;
    case SNP_CLEAN_INVALID:
      if cr[l].is_shared then
        ic[l].state := IC_AGENT_WB;
      else
        if cr[l].pass_dirty then
          memory[l] := cr[l].data;
        end;
        agent_done(l);
      end;
    case SNP_MAKE_INVALID:
      if cr[l].is_shared then
        ic[l].state := IC_AGENT_WB;
      else
        clear_data(memory[l]);
        clear_data(visible[l]);
        agent_done(l);
      end;
    else
      agent_done(l);
    endswitch;
    clear_cr(l);
  end;

  -- An invalidating request that met a WriteBack in progress completes only
  -- once that WriteBack has reached memory.
  rule "interconnect completes request after WriteBack"
    ic[l].state = IC_AGENT_WB & wb[l].op = WB_NONE
  ==>
  begin
    switch ic[l].snoop
    case SNP_READ_UNIQUE:
      cpu[l].copy := memory[l];
      cpu[l].state := CPU_UC;
    case SNP_MAKE_INVALID:
      clear_data(memory[l]);
      clear_data(visible[l]);
    else
    endswitch;
    agent_done(l);
  end;
end;

-- PROPERTIES
invariant "single writer"
  forall l: line_t do
    held(l) -> cpu[l].state = CPU_I
  endforall;

invariant "CPU copy holds the visible value"
  forall l: line_t do
    cpu[l].state != CPU_I -> cpu[l].copy = visible[l]
  endforall;

invariant "quiet line holds the visible value"
  forall l: line_t do
    line_quiet(l) ->
      (cpu[l].state = CPU_UC | cpu[l].state = CPU_UD |
       (held(l) & !bridge[l].image_valid) |
       (held(l) & bridge[l].image = visible[l]) |
       (!held(l) & bridge[l].state != BL_EVICTING & memory[l] = visible[l]))
  endforall;

invariant "commit order within a stream"
  forall s: stream_t do forall k: seq_t do
    writes[s][k].state = W_COMMITTED -> older_done(s, k)
  endforall endforall;

liveness "every write ends committed or dropped"
  run_done();

-- A finished run starts again, so only an unfinished run can stall.
rule "finished run restarts"
  run_done() &
  (forall l: line_t do
     line_quiet(l) & bridge[l].state = BL_FREE & cpu[l].state = CPU_I
   endforall)
==>
begin
  reset_all();
end;
