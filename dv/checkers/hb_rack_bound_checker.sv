// RACK bound after the last R beat of an ownership request, seen at the ACE port.
module hb_rack_bound_checker
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                ace_arvalid,
    input logic                ace_arready,
    input logic [ACE_ID_W-1:0] ace_arid,
    input logic [         7:0] ace_arlen,
    input logic [         3:0] ace_arsnoop,
    input logic                ace_rvalid,
    input logic                ace_rready,
    input logic [ACE_ID_W-1:0] ace_rid,
    input logic                ace_rack,
    input logic                ace_acvalid,
    input logic                ace_acready
);

  // The commits held at ownership retire one per cycle and port through a
  // round-robin pick over the tracker entries, so the last of them retires
  // within NUM_TRK cycles after the owned status arrives. Fill, owned status,
  // release of the hold and the RACK flop add four cycles, and every AC
  // handshake stops all commits for one cycle. RACK leaves in R order, so the
  // snoops are counted from the last beat of the oldest waiting response.
  localparam int unsigned RACK_BASE = NUM_TRK + 4;
  localparam int unsigned RACK_PER_SNOOP = 1;
  localparam int unsigned NUM_IDS = 2 ** ACE_ID_W;
  localparam int unsigned ORDER_DEPTH = NUM_IDS;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned TIME_W = 32;

  typedef struct packed {
    logic              own;
    logic [TIME_W-1:0] beat_cycle;
    logic [TIME_W-1:0] beat_snoops;
    logic [TIME_W-1:0] first_snoops;  // AC handshakes before the oldest waiting beat
  } rack_entry_t;

  // TIME AND SNOOP COUNT
  logic [TIME_W-1:0] cycle_q;
  logic [TIME_W-1:0] snoops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      snoops_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (ace_acvalid && ace_acready) snoops_q <= snoops_q + 1'b1;
    end
  end

  // OPEN TRANSACTIONS BY ID
  // A MakeUnique returns one beat whatever its length field says.
  logic [NUM_IDS-1:0]      open_q;
  logic [NUM_IDS-1:0]      own_q;
  logic [NUM_IDS-1:0][7:0] left_q;
  logic                    ar_fire_s0;
  logic                    r_fire_s0;
  logic                    r_last_s0;

  assign ar_fire_s0 = ace_arvalid && ace_arready;
  assign r_fire_s0  = ace_rvalid && ace_rready && open_q[ace_rid];
  assign r_last_s0  = r_fire_s0 && (left_q[ace_rid] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      own_q  <= '0;
      left_q <= '0;
    end else begin
      if (r_fire_s0) begin
        open_q[ace_rid] <= !r_last_s0;
        left_q[ace_rid] <= left_q[ace_rid] - 1'b1;
      end
      if (ar_fire_s0) begin
        open_q[ace_arid] <= 1'b1;
        own_q[ace_arid] <= !ace_arid[ACE_ID_W-1];
        left_q[ace_arid] <= (!ace_arid[ACE_ID_W-1] && (ace_arsnoop == ARSNOOP_MAKE_UNIQUE)) ?
            8'd0 : ace_arlen;
      end
    end
  end

  // RACK ORDER
  rack_entry_t [ORDER_DEPTH-1:0] order_q;
  logic        [    ORDER_W-1:0] wr_ptr_q;
  logic        [    ORDER_W-1:0] rd_ptr_q;
  logic        [      ORDER_W:0] count_q;
  rack_entry_t                   head_s0;
  rack_entry_t                   entry_s0;

  assign head_s0 = order_q[rd_ptr_q];

  always_comb begin
    entry_s0 = '0;
    entry_s0.own = own_q[ace_rid];
    entry_s0.beat_cycle = cycle_q;
    entry_s0.beat_snoops = snoops_q;
    entry_s0.first_snoops = (count_q != '0) ? head_s0.beat_snoops : snoops_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (r_last_s0) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ace_rack) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (r_last_s0 != ace_rack) count_q <= r_last_s0 ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_last_s0) order_q[wr_ptr_q] <= entry_s0;
  end

  // BOUND
  logic [TIME_W-1:0] age_s0;
  logic [TIME_W-1:0] bound_s0;

  assign age_s0 = cycle_q - head_s0.beat_cycle;
  assign bound_s0 = TIME_W'(RACK_BASE) + TIME_W'(RACK_PER_SNOOP) * (snoops_q - head_s0.first_snoops);

  rack_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_rack |-> (count_q != '0));

  // Checked in every cycle of the wait, so a RACK that never comes fails too
  rack_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((count_q != '0) && head_s0.own) |-> (age_s0 <= bound_s0));

  rack_waited_on_commits_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      ace_rack && head_s0.own && (age_s0 > TIME_W'(8)));

endmodule

bind hb_iocb hb_rack_bound_checker u_hb_rack_bound_checker (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .ace_arvalid(ace_arvalid),
    .ace_arready(ace_arready),
    .ace_arid   (ace_arid),
    .ace_arlen  (ace_arlen),
    .ace_arsnoop(ace_arsnoop),
    .ace_rvalid (ace_rvalid),
    .ace_rready (ace_rready),
    .ace_rid    (ace_rid),
    .ace_rack   (ace_rack),
    .ace_acvalid(ace_acvalid),
    .ace_acready(ace_acready)
);
