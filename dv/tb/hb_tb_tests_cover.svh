// B ENTRIES ALL RESERVED
// BREADY is held low while a port takes bursts until every B entry is
// reserved, with an error burst among them and one more burst waiting at AW.
// AWREADY must stay low while every entry is reserved. A single BREADY cycle
// frees the oldest entry, and the waiting AW must then be taken before any
// further B, which reserves every entry again. The scoreboard checks each B
// against the reference model, the entry monitor checks the AW order of the
// Bs, and the error log is checked after every round.
class hb_tb_b_queue_full_test extends hb_tb_b_entry_test;
  localparam int Rounds = 6;
  localparam int RiseCycles = 16;  // B handshake to the next AW handshake
  localparam bit [31:0] NoWindow = 32'h9000_0000;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // One BREADY cycle: the agent drives BREADY on the falling edge, so the
  // knob is raised after one rising edge and lowered after the next. The
  // task returns on the falling edge after the handshake was sampled.
  task pulse_bready(int port);
    @(posedge env.sys.clk);
    env.dev[port].b_ready_pct = 100;
    @(posedge env.sys.clk);
    env.dev[port].b_ready_pct = 0;
    @(negedge env.sys.clk);
  endtask

  task one_round(int round, int port);
    localparam int Entries = hb_tb_b_entry_monitor::Entries;
    hb_tb_b_entry_monitor monitor = monitors[port];
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] base;
    bit [31:0] err_addr;
    bit [3:0] first_id;
    bit [3:0] err_id;
    int err_index;
    int err_code;
    bit [7:0] err_len;
    bit [1:0] err_burst;
    int window;
    int kind;
    int hold;
    int waited;
    longint b_before;
    longint aw_before;

    window = rng.chance(50) ? 1 : 0;
    base = {env.windows[window].base_page, 12'b0} + 32'(32'h1000 * (round + 1));
    first_id = fold_id(4'(rng.range(0, 15)));
    kind = (round + port) % 3;
    err_index = Entries - 1 - int'(rng.range(0, 7));

    // Error burst with the ID of the burst before it or the ID of its place
    err_id = fold_id(rng.chance(50) ? first_id + 4'(err_index - 1) : first_id + 4'(err_index));
    err_len = 8'(rng.range(0, 3));
    err_burst = BURST_INCR;
    case (kind)
      0: begin
        err_addr = NoWindow + 32'(64 * round);
        err_code = ERR_DECODE;
      end
      1: begin
        err_addr = base + 32'(64 * err_index);
        err_burst = BURST_FIXED;
        err_code = ERR_BURST;
      end
      default: begin
        // The burst starts inside the window and its last byte lies past the limit
        err_addr = {env.windows[window].limit_page, 12'hFF8};
        err_len = 8'(rng.range(1, 3));
        err_code = ERR_DECODE;
      end
    endcase

    // Every entry reserved and one burst waiting
    env.dev[port].b_ready_pct = 0;
    for (int index = 0; index <= Entries; index++) begin
      bit [7:0] len = rng.chance(50) ? 8'd7 : 8'(rng.range(0, 3));
      if (index == err_index)
        env.send(port, env.make_burst(port, err_id, err_addr, err_len, 3, err_burst));
      else
        env.send(port, env.make_burst(port, fold_id(first_id + 4'(index)), base + 32'(64 * index),
                                      len, 3, BURST_INCR));
    end
    wait_stop(port, 100);
    hold = int'(rng.range(2, 60));
    env.cycles(hold);

    waited = 0;
    while (env.dev[port].vif.bvalid !== 1'b1) begin
      @(negedge env.sys.clk);
      waited++;
      if (waited > 2000) tb_fail($sformatf("round %0d: no B offered with every entry reserved",
                                           round));
    end

    // One B frees one entry for the waiting AW
    b_before  = monitor.b_total;
    aw_before = monitor.aw_total;
    pulse_bready(port);
    if (monitor.b_total != b_before + 1)
      monitor.note($sformatf("%0d B handshakes in one BREADY cycle", monitor.b_total - b_before));
    waited = 0;
    while (monitor.aw_total == aw_before && waited <= RiseCycles) begin
      @(negedge env.sys.clk);
      waited++;
    end
    if (monitor.aw_total == aw_before)
      monitor.note($sformatf("waiting AW not taken within %0d cycles of the B handshake",
                             RiseCycles));
    else
      $display("round %0d port %0d: AW taken %0d cycles after the B handshake", round, port,
               monitor.last_aw_cycle - monitor.last_b_cycle);
    env.cycles(int'(rng.range(4, 40)));
    if (monitor.reserved() != Entries)
      monitor.note($sformatf("%0d entries reserved after the waiting AW, expected %0d",
                             monitor.reserved(), Entries));
    if (monitor.b_total != b_before + 1) monitor.note("B taken with BREADY low");

    env.dev[port].b_ready_pct = 100;
    env.wait_responses(5_000);
    $display("round %0d port %0d: error code %0d id %0h at entry %0d, held %0d cycles", round, port,
             err_code, err_id, err_index, hold);
    env.expect_error(err_code, port, err_id, 1, err_addr, 1);
    check_monitors($sformatf("round %0d", round));
  endtask

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup(8);
    start_monitors();
    for (int round = 0; round < Rounds; round++) one_round(round, round % 2);

    // Random traffic with error bursts and B backpressure on both ports
    for (int count = 0; count < 24; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        env.dev[port].b_ready_pct = 20;
        if (count % 6 == 5)
          env.send(port, env.make_burst(port, 4'(env.rng.range(0, 7)), NoWindow + 32'(64 * count),
                                        0, 3, BURST_INCR));
        else
          env.send(port, random_burst(port, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)),
                                      0));
      end
    end
    env.wait_responses();
    env.dev[0].b_ready_pct = 100;
    env.dev[1].b_ready_pct = 100;
    env.drain_and_check();
    check_monitors("random traffic");
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.expect_no_error();
  endtask
endclass

function automatic hb_tb_test create_cover_test(string name, hb_tb_env env);
  case (name)
    "b_queue_full": begin
      hb_tb_b_queue_full_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
