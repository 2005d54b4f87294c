// Handshake and occupancy checks for hb_fifo.
module hb_fifo_checker #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count_q
);

  count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_W'(DEPTH));

  output_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  no_push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q == CNT_W'(DEPTH)) |-> !in_ready);

endmodule

bind hb_fifo hb_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_hb_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count_q  (count_q)
);
