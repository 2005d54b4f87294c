typedef class hb_tb_scoreboard;
typedef class hb_tb_read_scoreboard;

// DEVICE READ BURST, AS ISSUED AND AS RETURNED
class hb_tb_read;
  int unsigned              seq;
  int                       port;
  bit                [ 3:0] id;
  bit                [31:0] addr;
  bit                [ 7:0] len;
  bit                [ 2:0] size;
  bit                [ 1:0] burst;
  int unsigned              ar_delay;  // idle cycles before AR
  longint                   ar_cycle;
  longint                   first_valid_cycle;
  longint                   last_cycle;
  bit                [63:0] data               [$];
  bit                [ 1:0] resp               [$];
  hb_tb_write_kind_e        kind;
  int                       window;
  bit                       coherent;
  bit                       done;

  function new();
    ar_cycle = -1;
    first_valid_cycle = -1;
    last_cycle = -1;
    window = -1;
  endfunction

  function bit [31:0] beat_addr(int beat);
    return beat_address(addr, len, size, burst, beat);
  endfunction

  function string describe();
    return $sformatf("read port %0d id %0h addr %08h len %0d size %0d burst %0d seq %0d", port, id,
                     addr, len, size, burst, seq);
  endfunction
endclass

// AXI4 device write agent: AW, W and B driver with its own monitor. Signals
// are driven on the falling edge and sampled on the rising edge.
class hb_tb_dev_agent;
  int                         port;
  virtual hb_tb_dev_if        vif;
  virtual hb_tb_sys_if        sys;
  hb_tb_rng                   rng;
  hb_tb_scoreboard            sb;
  hb_tb_read_scoreboard       rsb;
  hb_tb_rng                   read_rng;

  // KNOBS
  int unsigned                aw_gap_pct;
  int unsigned                w_gap_pct;
  int unsigned                b_ready_pct;
  bit                         b_hold;  // BREADY held low while set
  int unsigned                ar_gap_pct;
  int unsigned                r_ready_pct;
  bit                         r_hold;  // RREADY held low while set

  // Narrow beats carry extra strobes on the lanes outside their address. The
  // monitor records only the active lanes, since the others must be ignored.
  bit                         stray_strobes;
  bit                  [ 7:0] stray_pattern;
  longint                     stray_bits;

  // DRIVER STATE
  hb_tb_burst                 aw_queue    [$];
  hb_tb_burst                 w_queue     [$];
  hb_tb_burst                 aw_item;
  int unsigned                aw_wait;
  bit                         aw_active;
  bit                         w_active;
  int                         w_beat;

  // MONITOR STATE
  bit                  [63:0] early_data  [$];
  bit                  [ 7:0] early_strb  [$];
  bit                         early_last  [$];
  longint                     early_cycle [$];  // W handshake of each beat
  hb_tb_write                 awaiting    [$];
  longint                     w_bytes;
  longint                     aw_count;

  // READ DRIVER STATE
  hb_tb_read                  ar_queue    [$];
  hb_tb_read                  ar_item;
  int unsigned                ar_wait;
  bit                         ar_active;
  longint                     ar_count;

  function new(int port, virtual hb_tb_dev_if vif, virtual hb_tb_sys_if sys, hb_tb_rng rng);
    this.port = port;
    this.vif = vif;
    this.sys = sys;
    this.rng = rng;
    b_ready_pct = 100;
    r_ready_pct = 100;
    stray_pattern = 8'hFF;
    // Reads draw from their own generator, so the write stimulus of a seed
    // stays the same whether or not a test reads.
    read_rng = new(rng.state ^ 64'h5245_4144_5345_4544);
  endfunction

  function void send(hb_tb_burst item);
    item.port = port;
    item.aw_sent = 0;
    aw_queue.push_back(item);
    w_queue.push_back(item);
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && aw_item == null && w_queue.size() == 0;
  endfunction

  function int early_beats();
    return early_data.size();
  endfunction

  function void drive_idle();
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 1;
    vif.awid = 0;
    vif.awaddr = 0;
    vif.awlen = 0;
    vif.awsize = 0;
    vif.awburst = 0;
    vif.awlock = 0;
    vif.awcache = 0;
    vif.awprot = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.wlast = 0;
    vif.arid = 0;
    vif.araddr = 0;
    vif.arlen = 0;
    vif.arsize = 0;
    vif.arburst = 0;
    vif.arlock = 0;
    vif.arcache = 0;
    vif.arprot = 0;
  endfunction

  function void flush();
    aw_queue.delete();
    w_queue.delete();
    aw_item = null;
    aw_active = 0;
    w_active = 0;
    w_beat = 0;
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    early_cycle.delete();
    awaiting.delete();
    flush_read();
    drive_idle();
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n === 1'b1) sample ();
      @(negedge vif.clk);
      if (sys.rst_n === 1'b1) drive();
      else drive_idle();
    end
  endtask

  // MONITOR
  function void sample ();
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;

    if (aw_fire) begin
      hb_tb_write write = new();
      write.port = port;
      write.id = vif.awid;
      write.addr = vif.awaddr;
      write.len = vif.awlen;
      write.size = vif.awsize;
      write.burst = vif.awburst;
      write.aw_cycle = sys.cycle;
      awaiting.push_back(write);
      aw_count++;
      sb.aw_seen(write);
      if (aw_item != null) aw_item.aw_sent = 1;
      aw_item   = null;
      aw_active = 0;
    end

    if (w_fire && stray_strobes && w_queue.size() != 0 && w_queue[0].size < 3)
      stray_bits += $countones(vif.wstrb & ~item_lanes(w_queue[0], w_beat));

    if (w_fire) begin
      early_data.push_back(vif.wdata);
      early_strb.push_back(vif.wstrb);
      early_last.push_back(vif.wlast);
      early_cycle.push_back(sys.cycle);
      w_bytes += $countones(vif.wstrb);
      w_active = 0;
      w_beat++;
      if (w_queue.size() != 0 && w_beat > int'(w_queue[0].len)) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end

    while (awaiting.size() != 0 && early_data.size() != 0) begin
      hb_tb_write write = awaiting[0];
      write.data.push_back(early_data.pop_front());
      if (stray_strobes && write.size < 3)
        write.strb.push_back(early_strb.pop_front() & beat_lanes(
                             write.addr, write.len, write.size, write.burst, write.strb.size()));
      else write.strb.push_back(early_strb.pop_front());
      write.last.push_back(early_last.pop_front());
      sb.w_beat(write, write.data.size() - 1, early_cycle.pop_front());
      if (write.complete()) begin
        write.w_done_cycle = sys.cycle;
        void'(awaiting.pop_front());
        sb.w_done(write);
      end
    end

    if (b_fire) sb.b_seen(port, vif.bid, vif.bresp, sys.cycle);
    sample_read();
  endfunction

  function bit [7:0] item_lanes(hb_tb_burst item, int beat);
    return beat_lanes(item.addr, item.len, item.size, item.burst, beat);
  endfunction

  // DRIVER
  function void drive();
    if (aw_item == null && aw_queue.size() != 0) begin
      aw_item = aw_queue.pop_front();
      aw_wait = aw_item.aw_delay;
    end
    if (aw_item != null && !aw_active) begin
      if (aw_wait > 0) aw_wait--;
      else if (!rng.chance(aw_gap_pct)) aw_active = 1;
    end
    vif.awvalid = aw_active;
    if (aw_active) begin
      vif.awid = aw_item.id;
      vif.awaddr = aw_item.addr;
      vif.awlen = aw_item.len;
      vif.awsize = aw_item.size;
      vif.awburst = aw_item.burst;
      vif.awlock = rng.chance(5);
      vif.awcache = rng.next() [3:0];
      vif.awprot = rng.next() [2:0];
    end

    if (!w_active && w_queue.size() != 0) begin
      hb_tb_burst item = w_queue[0];
      if (item.w_pause_cycles != 0 && w_beat == item.w_pause_beat && (item.w_first || item.aw_sent))
        item.w_pause_cycles--;
      else if ((item.w_first || item.aw_sent) && !rng.chance(w_gap_pct)) w_active = 1;
    end
    vif.wvalid = w_active;
    if (w_active) begin
      vif.wdata = w_queue[0].data[w_beat];
      vif.wstrb = w_queue[0].strb[w_beat];
      if (stray_strobes && w_queue[0].size < 3)
        vif.wstrb = vif.wstrb | (~item_lanes(w_queue[0], w_beat) & stray_pattern);
      vif.wlast = w_queue[0].last[w_beat];
    end

    vif.bready = rng.chance(b_ready_pct) && !b_hold;
    drive_read();
  endfunction

  // READ SIDE
  function void send_read(hb_tb_read item);
    item.port = port;
    ar_queue.push_back(item);
  endfunction

  function bit read_idle();
    return ar_queue.size() == 0 && ar_item == null;
  endfunction

  function void flush_read();
    ar_queue.delete();
    ar_item   = null;
    ar_active = 0;
  endfunction

  function void sample_read();
    bit ar_fire;
    bit r_fire;
    ar_fire = vif.arvalid === 1'b1 && vif.arready === 1'b1;
    r_fire  = vif.rvalid === 1'b1 && vif.rready === 1'b1;

    if (ar_fire && ar_item != null) begin
      ar_item.ar_cycle = sys.cycle;
      ar_count++;
      rsb.ar_seen(ar_item);
      ar_item   = null;
      ar_active = 0;
    end
    if (vif.rvalid === 1'b1) rsb.r_valid(port, vif.rid, sys.cycle);
    if (r_fire) rsb.r_beat(port, vif.rid, vif.rdata, vif.rresp, vif.rlast, sys.cycle);
    rsb.port_cycle(port, ar_active, vif.rvalid === 1'b1 && vif.rready !== 1'b1, sys.cycle);
  endfunction

  function void drive_read();
    if (ar_item == null && ar_queue.size() != 0) begin
      ar_item = ar_queue.pop_front();
      ar_wait = ar_item.ar_delay;
    end
    if (ar_item != null && !ar_active) begin
      if (ar_wait > 0) ar_wait--;
      else if (ar_gap_pct == 0 || !read_rng.chance(ar_gap_pct)) ar_active = 1;
    end
    vif.arvalid = ar_active;
    if (ar_active) begin
      vif.arid = ar_item.id;
      vif.araddr = ar_item.addr;
      vif.arlen = ar_item.len;
      vif.arsize = ar_item.size;
      vif.arburst = ar_item.burst;
      vif.arlock = read_rng.chance(5);
      vif.arcache = read_rng.next() [3:0];
      vif.arprot = read_rng.next() [2:0];
    end
    if (r_hold) vif.rready = 0;
    else if (r_ready_pct >= 100) vif.rready = 1;
    else vif.rready = read_rng.chance(r_ready_pct);
  endfunction
endclass
