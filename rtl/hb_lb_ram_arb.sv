// Line data storage: two slot RAMs, write arbitration and the merged read port.
module hb_lb_ram_arb
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SELECT MASKS
    input line_mask_vec_t line_all_sel_q,

    // FILL
    input logic ace_lb_fill_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    input fill_t ace_lb_fill_q,  // end of request flags belong to the state machine
    // verilator lint_on UNUSEDSIGNAL

    // DEVICE WORDS
    input  logic      [NUM_PORTS-1:0] ing_lb_word_valid_q,
    input  dev_word_t [NUM_PORTS-1:0] ing_lb_word_q,
    output logic      [NUM_PORTS-1:0] lb_ing_word_ready_s0,

    // READ PORT, SNOOP FIRST
    input  logic                     snp_lb_ram_rd_valid_s0,
    input  ram_rd_t                  snp_lb_ram_rd_s0,
    output logic                     lb_snp_ram_rd_ready_s0,
    output logic                     lb_snp_ram_data_valid_s1,
    output logic    [ACE_DATA_W-1:0] lb_snp_ram_data_s1,
    input  logic                     ace_lb_ram_rd_valid_s0,
    input  ram_rd_t                  ace_lb_ram_rd_s0,
    output logic                     lb_ace_ram_rd_ready_s0,
    output logic                     lb_ace_ram_data_valid_s1,
    output logic    [ACE_DATA_W-1:0] lb_ace_ram_data_s1
);

  typedef logic [ACE_STRB_W-1:0] word_strb_t;
  typedef word_strb_t [WORDS_PER_LINE-1:0] line_words_t;

  // A line index would drive the select of every line's mask, so each
  // request carries its line as one bit per line as well. Device words also
  // carry their word as one bit per word, which keeps their word register
  // off the lane selects here and in the line state.
  function automatic word_strb_t word_sel(input line_mask_vec_t sel,
                                          input logic [NUM_LINES-1:0] line_onehot,
                                          input logic [WORDS_PER_LINE-1:0] word_onehot);
    line_words_t words;
    word_strb_t  picked;
    words = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      words |= line_onehot[l] ? line_words_t'(sel[l]) : '0;
    end
    picked = '0;
    for (int unsigned w = 0; w < WORDS_PER_LINE; w++) begin
      picked |= word_onehot[w] ? words[w] : '0;
    end
    return picked;
  endfunction

  // FILL WRITES
  word_strb_t                      fill_sel_s0;
  word_strb_t                      fill_a_be_s0;
  word_strb_t                      fill_b_be_s0;
  logic       [    RAM_ADDR_W-1:0] fill_addr_s0;
  logic       [WORDS_PER_LINE-1:0] fill_word_onehot_s0;
  logic                            fill_write_s0;

  assign fill_write_s0 = ace_lb_fill_valid_q && ace_lb_fill_q.has_data;
  assign fill_addr_s0 = ram_addr(ace_lb_fill_q.line, ace_lb_fill_q.word);
  assign fill_word_onehot_s0 = WORDS_PER_LINE'(1) << ace_lb_fill_q.word;
  assign fill_sel_s0 = word_sel(line_all_sel_q, ace_lb_fill_q.line_onehot, fill_word_onehot_s0);
  assign fill_a_be_s0 = fill_write_s0 ? ~fill_sel_s0 : '0;
  assign fill_b_be_s0 = fill_write_s0 ? fill_sel_s0 : '0;

  // READ REQUEST
  logic    [    RAM_ADDR_W-1:0] snp_addr_s0;
  logic    [    RAM_ADDR_W-1:0] ace_addr_s0;
  logic                         snp_fire_s0;
  logic                         ace_fire_s0;
  // verilator lint_off UNUSEDSIGNAL
  ram_rd_t                      rd_req_s0;  // the address is formed from each reader's index
  // verilator lint_on UNUSEDSIGNAL
  logic    [    RAM_ADDR_W-1:0] rd_addr_s0;
  logic    [WORDS_PER_LINE-1:0] rd_word_onehot_s0;
  logic                         rd_fire_s0;

  // Neither reader ever reads a line that is being filled. The guard keeps
  // the macro legal should that ever change.
  assign snp_addr_s0 = ram_addr(snp_lb_ram_rd_s0.line, snp_lb_ram_rd_s0.word);
  assign ace_addr_s0 = ram_addr(ace_lb_ram_rd_s0.line, ace_lb_ram_rd_s0.word);
  assign lb_snp_ram_rd_ready_s0 = !(fill_write_s0 && (fill_addr_s0 == snp_addr_s0));
  assign lb_ace_ram_rd_ready_s0 = !snp_lb_ram_rd_valid_s0
      && !(fill_write_s0 && (fill_addr_s0 == ace_addr_s0));
  assign snp_fire_s0 = snp_lb_ram_rd_valid_s0 && lb_snp_ram_rd_ready_s0;
  assign ace_fire_s0 = ace_lb_ram_rd_valid_s0 && lb_ace_ram_rd_ready_s0;
  assign rd_fire_s0 = snp_fire_s0 || ace_fire_s0;
  assign rd_req_s0 = snp_lb_ram_rd_valid_s0 ? snp_lb_ram_rd_s0 : ace_lb_ram_rd_s0;
  assign rd_addr_s0 = snp_lb_ram_rd_valid_s0 ? snp_addr_s0 : ace_addr_s0;
  assign rd_word_onehot_s0 = WORDS_PER_LINE'(1) << rd_req_s0.word;

  // DEVICE WORD NEEDS
  word_strb_t [NUM_PORTS-1:0]                 word_a_be_s0;
  word_strb_t [NUM_PORTS-1:0]                 word_b_be_s0;
  logic       [NUM_PORTS-1:0][RAM_ADDR_W-1:0] word_addr_s0;
  logic       [NUM_PORTS-1:0]                 word_ok_s0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      word_strb_t sel;
      sel = word_sel(line_all_sel_q, ing_lb_word_q[p].line_onehot, ing_lb_word_q[p].word_onehot);
      word_a_be_s0[p] = ing_lb_word_q[p].strb & sel;
      word_b_be_s0[p] = ing_lb_word_q[p].strb & ~sel;
      word_addr_s0[p] = ram_addr(ing_lb_word_q[p].line, ing_lb_word_q[p].word);
      word_ok_s0[p] = ing_lb_word_valid_q[p]
          && !(rd_fire_s0 && (rd_addr_s0 == word_addr_s0[p]))
          && !((word_a_be_s0[p] != '0) && (fill_a_be_s0 != '0))
          && !((word_b_be_s0[p] != '0) && (fill_b_be_s0 != '0));
    end
  end

  // PORT ARBITRATION
  logic [PORT_IDX_W-1:0] priority_port_q;
  logic [PORT_IDX_W-1:0] other_port_s0;
  logic                  clash_s0;
  logic [ NUM_PORTS-1:0] grant_s0;

  assign other_port_s0 = ~priority_port_q;
  assign clash_s0 = ((word_a_be_s0[priority_port_q] != '0) && (word_a_be_s0[other_port_s0] != '0))
      || ((word_b_be_s0[priority_port_q] != '0) && (word_b_be_s0[other_port_s0] != '0));

  always_comb begin
    grant_s0 = '0;
    grant_s0[priority_port_q] = word_ok_s0[priority_port_q];
    grant_s0[other_port_s0] = word_ok_s0[other_port_s0]
        && !(word_ok_s0[priority_port_q] && clash_s0);
  end

  assign lb_ing_word_ready_s0 = grant_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_port_q <= '0;
    end else if (grant_s0[priority_port_q]) begin
      priority_port_q <= other_port_s0;
    end
  end

  // SLOT WRITE PORTS
  logic                        a_wr_en_s0;
  logic       [RAM_ADDR_W-1:0] a_wr_addr_s0;
  word_strb_t                  a_wr_be_s0;
  logic       [ACE_DATA_W-1:0] a_wr_data_s0;
  logic                        b_wr_en_s0;
  logic       [RAM_ADDR_W-1:0] b_wr_addr_s0;
  word_strb_t                  b_wr_be_s0;
  logic       [ACE_DATA_W-1:0] b_wr_data_s0;

  always_comb begin
    a_wr_en_s0   = 1'b0;
    a_wr_addr_s0 = fill_addr_s0;
    a_wr_be_s0   = fill_a_be_s0;
    a_wr_data_s0 = ace_lb_fill_q.data;
    b_wr_en_s0   = 1'b0;
    b_wr_addr_s0 = fill_addr_s0;
    b_wr_be_s0   = fill_b_be_s0;
    b_wr_data_s0 = ace_lb_fill_q.data;

    if (fill_a_be_s0 != '0) begin
      a_wr_en_s0 = 1'b1;
    end
    if (fill_b_be_s0 != '0) begin
      b_wr_en_s0 = 1'b1;
    end

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (grant_s0[p] && (word_a_be_s0[p] != '0)) begin
        a_wr_en_s0   = 1'b1;
        a_wr_addr_s0 = word_addr_s0[p];
        a_wr_be_s0   = word_a_be_s0[p];
        a_wr_data_s0 = ing_lb_word_q[p].data;
      end
      if (grant_s0[p] && (word_b_be_s0[p] != '0)) begin
        b_wr_en_s0   = 1'b1;
        b_wr_addr_s0 = word_addr_s0[p];
        b_wr_be_s0   = word_b_be_s0[p];
        b_wr_data_s0 = ing_lb_word_q[p].data;
      end
    end
  end

  // SLOT RAMS
  logic [ACE_DATA_W-1:0] a_rd_data_s1;
  logic [ACE_DATA_W-1:0] b_rd_data_s1;

  hb_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ACE_DATA_W)
  ) u_slot_a (
      .clk    (clk),
      .wr_en  (a_wr_en_s0),
      .wr_addr(a_wr_addr_s0),
      .wr_be  (a_wr_be_s0),
      .wr_data(a_wr_data_s0),
      .rd_en  (rd_fire_s0),
      .rd_addr(rd_addr_s0),
      .rd_data(a_rd_data_s1)
  );

  hb_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ACE_DATA_W)
  ) u_slot_b (
      .clk    (clk),
      .wr_en  (b_wr_en_s0),
      .wr_addr(b_wr_addr_s0),
      .wr_be  (b_wr_be_s0),
      .wr_data(b_wr_data_s0),
      .rd_en  (rd_fire_s0),
      .rd_addr(rd_addr_s0),
      .rd_data(b_rd_data_s1)
  );

  // READ MERGE
  // The slot of each byte is fixed in the request cycle, so a later flip of
  // sel cannot tear the returned word.
  word_strb_t rd_from_b_q;
  logic       rd_snp_valid_q;
  logic       rd_ace_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_snp_valid_q <= 1'b0;
      rd_ace_valid_q <= 1'b0;
    end else begin
      rd_snp_valid_q <= snp_fire_s0;
      rd_ace_valid_q <= ace_fire_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire_s0) begin
      rd_from_b_q <= word_sel(line_all_sel_q, rd_req_s0.line_onehot, rd_word_onehot_s0) ^
          {ACE_STRB_W{rd_req_s0.pending}};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < ACE_STRB_W; b++) begin
      lb_ace_ram_data_s1[8*b+:8] = rd_from_b_q[b] ? b_rd_data_s1[8*b+:8] : a_rd_data_s1[8*b+:8];
    end
  end

  assign lb_ace_ram_data_valid_s1 = rd_ace_valid_q;
  assign lb_snp_ram_data_valid_s1 = rd_snp_valid_q;
  assign lb_snp_ram_data_s1 = lb_ace_ram_data_s1;

endmodule
