// Reference model of the ordering, drop and RACK rules, checked against the tracker every cycle.
class tb_ref_model;
  tb_piece slot[NUM_TRK];  // null when the entry is free
  bit port_sticky[NUM_PORTS];
  bit id_sticky[NUM_PORTS][AXI_NUM_IDS];
  bit err_valid;
  bit [PORT_IDX_W-1:0] err_port;
  bit [AXI_ID_W-1:0] err_id;
  bit [ADDR_W-1:0] err_addr;  // first byte of the dropped piece
  int unsigned next_seq;
  int unsigned alloc_count;
  int unsigned retire_count;
  int unsigned commit_count;
  int unsigned drop_count;
  int unsigned burst_count;
  int unsigned burst_err_count;
  int unsigned nc_retire_count;
  int unsigned early_nc_count;  // non-coherent retires ahead of an older piece of their burst
  tb_piece stream_queue[NUM_PORTS][AXI_NUM_IDS][$];
  bit outcome_drop[int unsigned];  // retire outcome by placement order
  bit outcome_err[int unsigned];
  int unsigned burst_live[int unsigned];  // pieces placed and not retired, by burst serial
  bit burst_closed[int unsigned];  // last piece placed
  bit burst_err[int unsigned];  // an error reported by any piece

  function new();
    next_seq = 0;
  endfunction

  // QUERIES
  function int unsigned live_count();
    int unsigned n = 0;
    foreach (slot[i]) if (slot[i] != null) n++;
    return n;
  endfunction

  function bit has_older(tb_piece x);
    foreach (slot[i]) begin
      if (slot[i] != null && x.orders_behind(slot[i])) return 1;
    end
    return 0;
  endfunction

  function bit older_poisoned(tb_piece x);
    foreach (slot[i]) begin
      if (slot[i] != null && x.orders_behind(slot[i]) && slot[i].poisoned) return 1;
    end
    return 0;
  endfunction

  function bit older_doomed(tb_piece x);
    foreach (slot[i]) begin
      if (slot[i] != null && x.orders_behind(slot[i]) && slot[i].doomed) return 1;
    end
    return 0;
  endfunction

  function bit sticky_hit(bit [PORT_IDX_W-1:0] port, bit [AXI_ID_W-1:0] id, bit strict);
    bit any_id = 0;
    foreach (id_sticky[port][k]) any_id |= id_sticky[port][k];
    return port_sticky[port] || id_sticky[port][id] || (strict && any_id);
  endfunction

  function bit eligible(tb_piece x, trk_stim_t stim);
    if (!x.data_done || has_older(x)) return 0;
    if (!x.poisoned && !stim.commit_ok[x.line]) return 0;
    return 1;
  endfunction

  function bit is_retired(int unsigned seq);
    return outcome_drop.exists(seq);
  endfunction

  // CHECK ONE CYCLE
  // Returns an empty string when the outputs match, else the first mismatch.
  function string check(trk_stim_t stim, trk_obs_t obs);
    bit                          exp_free_valid = 0;
    int unsigned                 exp_free_idx = 0;
    bit          [NUM_LINES-1:0] exp_head = '0;
    bit          [NUM_LINES-1:0] exp_ready = '0;
    bit          [NUM_LINES-1:0] exp_datadone = '1;
    bit          [NUM_LINES-1:0] exp_rack = stim.owned_set;
    bit          [NUM_PORTS-1:0] exp_busy = '0;
    bit          [NUM_PORTS-1:0] exp_sticky = '0;

    if ((stim.commit_ok & stim.line_err) != '0) return "stimulus drove commit_ok with line_err";

    // free entry, lowest index first
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (slot[i] == null) begin
        exp_free_valid = 1;
        exp_free_idx   = i;
      end
    end
    if (obs.free_valid != exp_free_valid)
      return $sformatf("free_valid %0d, expected %0d", obs.free_valid, exp_free_valid);
    if (exp_free_valid && int'(obs.free_idx) != int'(exp_free_idx))
      return $sformatf("free_idx %0d, expected lowest free %0d", obs.free_idx, exp_free_idx);

    // per-line and per-port status
    foreach (slot[i]) begin
      tb_piece x = slot[i];
      if (x == null) continue;
      exp_busy[x.port] = 1;
      if (!x.poisoned && !has_older(x)) begin
        exp_head[x.line] = 1;
        if (x.data_done) exp_ready[x.line] = 1;
      end
      if (!x.data_done) exp_datadone[x.line] = 0;
      if (x.rack_pending) exp_rack[x.line] = 1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      exp_sticky[p] = port_sticky[p];
      for (int k = 0; k < AXI_NUM_IDS; k++) exp_sticky[p] |= id_sticky[p][k];
    end
    if (obs.head != exp_head) return $sformatf("line_head %h, expected %h", obs.head, exp_head);
    if (obs.ready != exp_ready)
      return $sformatf("line_ready %h, expected %h", obs.ready, exp_ready);
    if (obs.datadone != exp_datadone)
      return $sformatf("line_datadone %h, expected %h", obs.datadone, exp_datadone);
    if (obs.rack_hold != exp_rack)
      return $sformatf("rack_hold %h, expected %h", obs.rack_hold, exp_rack);
    if (obs.port_busy != exp_busy)
      return $sformatf("port_busy %b, expected %b", obs.port_busy, exp_busy);
    if (obs.drop_sticky != exp_sticky)
      return $sformatf("drop_sticky %b, expected %b", obs.drop_sticky, exp_sticky);

    // error event
    if (obs.err.valid != err_valid)
      return $sformatf("stream drop event %0d, expected %0d", obs.err.valid, err_valid);
    if (err_valid && (obs.err.code != ERR_STREAM_DROP || obs.err.port != err_port
                      || obs.err.id != err_id || obs.err.addr != err_addr))
      return $sformatf(
          "stream drop event code %0d port %0d id %0d, expected port %0d id %0d",
          obs.err.code,
          obs.err.port,
          obs.err.id,
          err_port,
          err_id
      );

    // retires
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit any_eligible = 0;
      foreach (slot[i]) begin
        if (slot[i] != null && int'(slot[i].port) == p && eligible(slot[i], stim)) any_eligible = 1;
      end
      if (!obs.retire_valid[p]) begin
        if (any_eligible) return $sformatf("port %0d retires nothing with an eligible entry", p);
        if (obs.report_valid[p]) return $sformatf("port %0d retire report without a retire", p);
      end else begin
        tb_piece x = slot[obs.retire[p].trk];
        bit      exp_err;
        if (x == null) return $sformatf("port %0d retires free entry %0d", p, obs.retire[p].trk);
        if (int'(x.port) != p)
          return $sformatf("port %0d retires entry %0d of the other port", p, x.trk);
        if (!x.data_done) return $sformatf("entry %0d retires before its data", x.trk);
        if (has_older(x)) return $sformatf("entry %0d retires ahead of an older write", x.trk);
        if (!x.poisoned && !stim.commit_ok[x.line])
          return $sformatf("entry %0d commits without commit_ok of line %0d", x.trk, x.line);
        if (obs.retire[p].drop != x.poisoned)
          return $sformatf(
              "entry %0d drop %0d, expected %0d", x.trk, obs.retire[p].drop, x.poisoned
          );
        if (obs.retire[p].drop != x.doomed)
          return $sformatf(
              "entry %0d drop %0d, but ordered behind a failure %0d",
              x.trk,
              obs.retire[p].drop,
              x.doomed
          );
        if (obs.retire[p].line != x.line || obs.retire[p].byte_lo != x.byte_lo
            || obs.retire[p].byte_hi != x.byte_hi)
          return $sformatf("entry %0d retire line or span wrong", x.trk);
        foreach (stream_queue[p][x.id][k]) begin
          tb_piece y = stream_queue[p][x.id][k];
          if (y == x) break;
          if (y.burst != x.burst)
            return $sformatf("port %0d id %0d retires ahead of an older burst", p, x.id);
          if (x.coherent)
            return $sformatf("port %0d id %0d coherent piece retires ahead of its burst", p, x.id);
        end
        exp_err = x.poisoned || x.burst_err;
        if (!obs.report_valid[p])
          return $sformatf("entry %0d retires without a report to its B entry", x.trk);
        if (obs.report[p].bq != x.bq || obs.report[p].err != exp_err)
          return $sformatf(
              "entry %0d report B entry %0d err %0d, expected B entry %0d err %0d",
              x.trk,
              obs.report[p].bq,
              obs.report[p].err,
              x.bq,
              exp_err
          );
      end
    end
    return "";
  endfunction

  // ADVANCE ONE CLOCK EDGE
  function string update(trk_stim_t stim, trk_obs_t obs);
    bit      poison_new[  NUM_TRK];
    bit      retiring  [  NUM_TRK];
    bit      port_set  [NUM_PORTS];
    bit      id_set    [NUM_PORTS] [AXI_NUM_IDS];
    tb_piece order     [        $];

    foreach (port_set[p]) port_set[p] = 0;
    foreach (id_set[p, k]) id_set[p][k] = 0;

    // poison spreads one level per cycle from the state before the edge
    foreach (slot[i]) begin
      tb_piece x = slot[i];
      poison_new[i] = 0;
      retiring[i]   = 0;
      if (x == null || x.poisoned) continue;
      poison_new[i] = stim.line_err[x.line] || older_poisoned(x);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (obs.retire_valid[p]) retiring[obs.retire[p].trk] = 1;
    end

    // RACK hold latches for pieces ready at ownership
    foreach (slot[i]) begin
      tb_piece x = slot[i];
      if (x == null || retiring[i]) continue;
      if (stim.owned_set[x.line] && !x.poisoned && x.data_done && !has_older(x)) x.rack_pending = 1;
    end

    // new piece, judged against every piece live before the edge
    if (stim.alloc_valid) begin
      tb_piece n = new();
      bit      hit;
      n.seq      = next_seq++;
      n.burst    = int'(stim.alloc_burst);
      n.trk      = int'(stim.alloc.trk);
      n.port     = stim.alloc.port;
      n.id       = stim.alloc.piece.id;
      n.strict   = stim.alloc.piece.strict;
      n.coherent = stim.alloc.piece.coherent;
      n.line     = stim.alloc.line;
      n.byte_lo  = stim.alloc.piece.byte_lo;
      n.byte_hi  = stim.alloc.piece.byte_hi;
      n.last     = stim.alloc.piece.last;
      n.bq       = stim.alloc.piece.bq;
      hit        = sticky_hit(n.port, n.id, n.strict);
      n.poisoned = hit || stim.line_err[n.line] || older_poisoned(n);
      n.doomed   = n.poisoned || older_doomed(n);
      err_valid  = hit;
      err_port   = n.port;
      err_id     = n.id;
      err_addr   = {stim.alloc.piece.line_addr, stim.alloc.piece.byte_lo};
      if (n.poisoned) begin
        if (n.strict) port_set[n.port] = 1;
        else id_set[n.port][n.id] = 1;
      end
      if (slot[n.trk] != null && !retiring[n.trk])
        return $sformatf("placement into live entry %0d", n.trk);
      foreach (slot[i]) begin
        if (slot[i] != null && slot[i].port == n.port && slot[i].bq == n.bq
            && slot[i].burst != n.burst)
          return $sformatf("stimulus placed B entry %0d of two live bursts", n.bq);
      end
      if (burst_closed.exists(n.burst) && burst_closed[n.burst])
        return $sformatf("stimulus placed a piece after the last of burst %0d", n.burst);
      if (!burst_live.exists(n.burst)) begin
        burst_live[n.burst] = 0;
        burst_err[n.burst]  = 0;
      end
      burst_live[n.burst]++;
      burst_closed[n.burst] = n.last;
      alloc_count++;
      stream_queue[n.port][n.id].push_back(n);
      order.push_back(n);
    end else begin
      err_valid = 0;
    end

    // retires free their entries
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (obs.retire_valid[p]) begin
        tb_piece x = slot[obs.retire[p].trk];
        foreach (stream_queue[p][x.id][k]) begin
          if (stream_queue[p][x.id][k] == x) begin
            if (k != 0) early_nc_count++;
            stream_queue[p][x.id].delete(k);
            break;
          end
        end
        outcome_drop[x.seq] = obs.retire[p].drop;
        outcome_err[x.seq]  = obs.report[p].err;
        retire_count++;
        if (obs.retire[p].drop) drop_count++;
        else commit_count++;
        if (!x.coherent) nc_retire_count++;
        burst_err[x.burst] |= obs.report[p].err;
        burst_live[x.burst]--;
        if (burst_live[x.burst] == 0 && burst_closed[x.burst]) begin
          burst_count++;
          if (burst_err[x.burst]) burst_err_count++;
        end
        slot[obs.retire[p].trk] = null;
      end
    end

    // data words
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (stim.word_fire[p]) begin
        tb_piece x = slot[stim.word[p].trk];
        if (x == null) return $sformatf("word for free entry %0d", stim.word[p].trk);
        if (stim.word[p].piece_end) x.data_done = 1;
        if (stim.word[p].burst_err) x.burst_err = 1;
      end
    end

    // newly poisoned pieces mark their streams
    foreach (slot[i]) begin
      if (slot[i] != null && poison_new[i]) begin
        slot[i].poisoned = 1;
        if (slot[i].strict) port_set[slot[i].port] = 1;
        else id_set[slot[i].port][slot[i].id] = 1;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (stim.drop_clear[p]) begin
        port_sticky[p] = 0;
        foreach (id_sticky[p][k]) id_sticky[p][k] = 0;
      end
      if (port_set[p]) port_sticky[p] = 1;
      foreach (id_set[p][k]) if (id_set[p][k]) id_sticky[p][k] = 1;
    end

    if (order.size() != 0) slot[order[0].trk] = order[0];

    // closure of failures in placement order
    order.delete();
    foreach (slot[i]) if (slot[i] != null) order.push_back(slot[i]);
    order.sort(x) with (x.seq);
    foreach (order[k]) begin
      if (order[k].poisoned) order[k].doomed = 1;
      else if (older_doomed(order[k])) order[k].doomed = 1;
    end
    return "";
  endfunction
endclass
