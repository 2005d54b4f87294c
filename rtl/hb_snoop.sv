// Snoop responder: AC lookup against line state, CR response and CD data.
module hb_snoop
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACE SNOOP CHANNELS
    input  logic                  ace_acvalid,
    output logic                  ace_acready,
    input  logic [    ADDR_W-1:0] ace_acaddr,
    input  logic [           3:0] ace_acsnoop,
    output logic                  ace_crvalid,
    input  logic                  ace_crready,
    output logic [           4:0] ace_crresp,
    output logic                  ace_cdvalid,
    input  logic                  ace_cdready,
    output logic [ACE_DATA_W-1:0] ace_cddata,
    output logic                  ace_cdlast,

    // LINE STATE
    input line_addr_vec_t                 lb_snp_line_addr_q,
    input logic           [NUM_LINES-1:0] lb_snp_line_owned_s0,
    input logic           [NUM_LINES-1:0] lb_snp_line_wb_issued_s0,
    input logic           [NUM_LINES-1:0] lb_snp_line_dirty_s0,

    // TAKE AND LOCK
    output logic      snp_lb_freeze_s0,
    output logic      snp_lb_take_valid_s1,
    output snp_take_t snp_lb_take_s1,
    output logic      snp_lb_unlock_s0,

    // LINE RAM READS
    output logic                     snp_lb_ram_rd_valid_s0,
    output ram_rd_t                  snp_lb_ram_rd_s0,
    input  logic                     lb_snp_ram_rd_ready_s0,
    input  logic                     lb_snp_ram_data_valid_s1,
    input  logic    [ACE_DATA_W-1:0] lb_snp_ram_data_s1,

    // ERROR LOG
    output err_event_t snp_reg_err_q
);

  localparam int unsigned COUNT_W = WORD_IDX_W + 1;

  typedef enum logic [1:0] {
    HIT_NONE      = 2'd0,
    HIT_OWNED     = 2'd1,
    HIT_WB_ISSUED = 2'd2,
    HIT_BAD_TYPE  = 2'd3
  } hit_e;

  typedef struct packed {
    hit_e                  hit;
    logic                  read_once;
    logic                  make_invalid;
    logic                  dirty;
    logic [LINE_IDX_W-1:0] line;
  } lookup_t;

  // AC REGISTER
  // The lookup runs in the cycle after the handshake from the line state
  // captured in the handshake cycle, so the AC ports see no lookup logic.
  // The line buffer holds commits and WriteBack issue for that one cycle,
  // which keeps the captured state exact for the lines the snoop can take.
  logic                 ac_fire_s0;
  logic                 lookup_valid_q;
  logic [   ADDR_W-1:0] ac_addr_q;
  logic [          3:0] ac_snoop_q;
  logic [NUM_LINES-1:0] ac_owned_q;
  logic [NUM_LINES-1:0] ac_wb_issued_q;
  logic [NUM_LINES-1:0] ac_dirty_q;

  assign ac_fire_s0 = ace_acvalid && ace_acready;
  assign snp_lb_freeze_s0 = ac_fire_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      ac_addr_q      <= '0;
      ac_snoop_q     <= '0;
      ac_owned_q     <= '0;
      ac_wb_issued_q <= '0;
      ac_dirty_q     <= '0;
    end else begin
      if (ac_fire_s0 || lookup_valid_q) lookup_valid_q <= ac_fire_s0;
      if (ac_fire_s0) begin
        ac_addr_q      <= ace_acaddr;
        ac_snoop_q     <= ace_acsnoop;
        ac_owned_q     <= lb_snp_line_owned_s0;
        ac_wb_issued_q <= lb_snp_line_wb_issued_s0;
        ac_dirty_q     <= lb_snp_line_dirty_s0;
      end
    end
  end

  // TYPE DECODE
  logic supported_s1;
  logic read_once_s1;
  logic make_invalid_s1;

  always_comb begin
    case (ac_snoop_q)
      ACSNOOP_READ_ONCE, ACSNOOP_READ_SHARED, ACSNOOP_READ_CLEAN,
      ACSNOOP_READ_NOT_SHARED_DIRTY, ACSNOOP_READ_UNIQUE, ACSNOOP_CLEAN_SHARED,
      ACSNOOP_CLEAN_INVALID, ACSNOOP_MAKE_INVALID:
      supported_s1 = 1'b1;
      default: supported_s1 = 1'b0;
    endcase
  end

  assign read_once_s1    = (ac_snoop_q == ACSNOOP_READ_ONCE);
  assign make_invalid_s1 = (ac_snoop_q == ACSNOOP_MAKE_INVALID);

  // LINE LOOKUP, CYCLE AFTER THE AC HANDSHAKE
  logic    [ NUM_LINES-1:0] owned_hit_s1;
  logic    [ NUM_LINES-1:0] wb_hit_s1;
  logic    [ NUM_LINES-1:0] hit_lines_s1;
  logic    [LINE_IDX_W-1:0] hit_line_s1;
  lookup_t                  lookup_s1;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      logic addr_match;
      addr_match = (lb_snp_line_addr_q[l] == ac_addr_q[ADDR_W-1:LINE_OFS_W]);
      owned_hit_s1[l] = addr_match && ac_owned_q[l];
      wb_hit_s1[l] = addr_match && ac_wb_issued_q[l];
    end
  end

  // At most one coherent line holds an address, so an OR encode is enough.
  assign hit_lines_s1 = owned_hit_s1 | wb_hit_s1;

  always_comb begin
    hit_line_s1 = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (hit_lines_s1[l]) hit_line_s1 |= LINE_IDX_W'(l);
    end
  end

  always_comb begin
    lookup_s1.hit = HIT_NONE;
    if (!supported_s1) begin
      lookup_s1.hit = HIT_BAD_TYPE;
    end else if (owned_hit_s1 != '0) begin
      lookup_s1.hit = HIT_OWNED;
    end else if (wb_hit_s1 != '0) begin
      lookup_s1.hit = HIT_WB_ISSUED;
    end
    lookup_s1.read_once = read_once_s1;
    lookup_s1.make_invalid = make_invalid_s1;
    lookup_s1.dirty = ((owned_hit_s1 & ac_dirty_q) != '0);
    lookup_s1.line = hit_line_s1;
  end

  // The take locks the line from the next edge. Commits in the lookup cycle
  // itself are held off by the freeze.
  assign snp_lb_take_valid_s1 = lookup_valid_q
      && ((lookup_s1.hit == HIT_OWNED) || (lookup_s1.hit == HIT_WB_ISSUED));
  assign snp_lb_take_s1.line_onehot = hit_lines_s1;
  assign snp_lb_take_s1.invalidate = (lookup_s1.hit == HIT_OWNED) && !read_once_s1;

  // RESPONSE, LOOKUP CYCLE
  logic [4:0] resp_s1;
  logic       data_s1;
  logic       locked_s1;

  always_comb begin
    resp_s1 = '0;
    data_s1 = 1'b0;
    case (lookup_s1.hit)
      HIT_OWNED: begin
        resp_s1[CRRESP_WAS_UNIQUE] = 1'b1;
        if (lookup_s1.read_once) begin
          resp_s1[CRRESP_IS_SHARED] = 1'b1;
          data_s1 = lookup_s1.dirty;
        end else if (!lookup_s1.make_invalid) begin
          resp_s1[CRRESP_PASS_DIRTY] = lookup_s1.dirty;
          data_s1 = lookup_s1.dirty;
        end
      end
      // Memory update stays with the WriteBack, so PassDirty is clear.
      HIT_WB_ISSUED: begin
        resp_s1[CRRESP_WAS_UNIQUE] = 1'b1;
        resp_s1[CRRESP_IS_SHARED] = 1'b1;
        data_s1 = 1'b1;
      end
      default: begin
        resp_s1 = '0;
      end
    endcase
    resp_s1[CRRESP_DATA_TRANSFER] = data_s1;
  end

  assign locked_s1 = (lookup_s1.hit == HIT_OWNED) || (lookup_s1.hit == HIT_WB_ISSUED);

  // CR OUTPUT
  logic       cr_valid_q;
  logic [4:0] cr_resp_q;
  logic       cr_load_s1;

  assign cr_load_s1 = lookup_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid_q <= 1'b0;
      cr_resp_q  <= '0;
    end else begin
      if (cr_load_s1 || ace_crready) cr_valid_q <= cr_load_s1 || (cr_valid_q && !ace_crready);
      if (cr_load_s1) cr_resp_q <= resp_s1;
    end
  end

  assign ace_crvalid = cr_valid_q;
  assign ace_crresp  = cr_resp_q;

  // CD READS
  // Words go out in wrap order from the word of the snoop address.
  logic                  rd_busy_q;
  logic [LINE_IDX_W-1:0] rd_line_q;
  logic [ NUM_LINES-1:0] rd_line_onehot_q;
  logic [WORD_IDX_W-1:0] rd_word_q;
  logic [WORD_IDX_W-1:0] rd_count_q;
  logic                  rd_start_s1;
  logic                  rd_fire_s0;
  logic                  rd_last_s0;

  assign rd_start_s1 = lookup_valid_q && data_s1;
  assign rd_fire_s0  = rd_busy_q && lb_snp_ram_rd_ready_s0;
  assign rd_last_s0  = rd_fire_s0 && (rd_count_q == WORD_IDX_W'(WORDS_PER_LINE - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q        <= 1'b0;
      rd_line_q        <= '0;
      rd_line_onehot_q <= '0;
      rd_word_q        <= '0;
      rd_count_q       <= '0;
    end else begin
      if (rd_start_s1 || rd_last_s0) rd_busy_q <= rd_start_s1;
      if (rd_start_s1) begin
        rd_line_q        <= lookup_s1.line;
        rd_line_onehot_q <= hit_lines_s1;
        rd_word_q        <= ac_addr_q[LINE_OFS_W-1-:WORD_IDX_W];
        rd_count_q       <= '0;
      end else if (rd_fire_s0) begin
        rd_word_q  <= rd_word_q + 1'b1;
        rd_count_q <= rd_count_q + 1'b1;
      end
    end
  end

  assign snp_lb_ram_rd_valid_s0       = rd_busy_q;
  assign snp_lb_ram_rd_s0.line        = rd_line_q;
  assign snp_lb_ram_rd_s0.line_onehot = rd_line_onehot_q;
  assign snp_lb_ram_rd_s0.word        = rd_word_q;
  assign snp_lb_ram_rd_s0.pending     = 1'b0;

  // LOCK RELEASE
  // The line stays locked until its CR handshake as well as its CD reads, so
  // a lost line never asks for ownership again before the interconnect has
  // its answer.
  logic lock_q;
  logic lock_cr_done_q;
  logic lock_rd_done_q;
  logic lock_start_s1;
  logic cr_fire_s0;

  assign lock_start_s1 = lookup_valid_q && locked_s1;
  assign cr_fire_s0 = ace_crvalid && ace_crready;
  assign snp_lb_unlock_s0 = lock_q && (lock_cr_done_q || cr_fire_s0) &&
      (lock_rd_done_q || rd_last_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q         <= 1'b0;
      lock_cr_done_q <= 1'b0;
      lock_rd_done_q <= 1'b0;
    end else if (lock_start_s1) begin
      lock_q         <= 1'b1;
      lock_cr_done_q <= 1'b0;
      lock_rd_done_q <= !data_s1;
    end else if (lock_q) begin
      if (snp_lb_unlock_s0) lock_q <= 1'b0;
      if (cr_fire_s0) lock_cr_done_q <= 1'b1;
      if (rd_last_s0) lock_rd_done_q <= 1'b1;
    end
  end

  // CD BUFFER
  logic [WORDS_PER_LINE-1:0][ACE_DATA_W-1:0] cd_word_q;
  logic [WORDS_PER_LINE-1:0]                 cd_full_q;
  logic [    WORD_IDX_W-1:0]                 cd_in_ptr_q;
  logic [    WORD_IDX_W-1:0]                 cd_out_ptr_q;
  logic [       COUNT_W-1:0]                 cd_owed_q;
  logic                                      cd_fire_s0;
  logic [WORDS_PER_LINE-1:0]                 cd_set_s0;
  logic [WORDS_PER_LINE-1:0]                 cd_clear_s0;

  assign cd_fire_s0 = ace_cdvalid && ace_cdready;

  always_comb begin
    cd_set_s0 = '0;
    cd_clear_s0 = '0;
    cd_set_s0[cd_in_ptr_q] = lb_snp_ram_data_valid_s1;
    cd_clear_s0[cd_out_ptr_q] = cd_fire_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_full_q    <= '0;
      cd_in_ptr_q  <= '0;
      cd_out_ptr_q <= '0;
      cd_owed_q    <= '0;
    end else begin
      if ((cd_set_s0 | cd_clear_s0) != '0) cd_full_q <= (cd_full_q & ~cd_clear_s0) | cd_set_s0;
      if (lb_snp_ram_data_valid_s1) cd_in_ptr_q <= cd_in_ptr_q + 1'b1;
      if (cd_fire_s0) cd_out_ptr_q <= cd_out_ptr_q + 1'b1;
      if (rd_start_s1) begin
        cd_owed_q <= COUNT_W'(WORDS_PER_LINE);
      end else if (cd_fire_s0) begin
        cd_owed_q <= cd_owed_q - 1'b1;
      end
    end
  end

  // Buffer words carry no reset because the full bits mark what is valid.
  always_ff @(posedge clk) begin
    if (lb_snp_ram_data_valid_s1) cd_word_q[cd_in_ptr_q] <= lb_snp_ram_data_s1;
  end

  assign ace_cdvalid = cd_full_q[cd_out_ptr_q];
  assign ace_cddata  = cd_word_q[cd_out_ptr_q];
  assign ace_cdlast  = (cd_out_ptr_q == WORD_IDX_W'(WORDS_PER_LINE - 1));

  // AC ACCEPTANCE
  // A new snoop waits until the previous one has its CR handshake and has
  // sent its CD data, so the CD buffer never holds two lines.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (!run_q) begin
      run_q <= 1'b1;
    end
  end

  assign ace_acready = run_q && !lookup_valid_q && !cr_valid_q && (cd_owed_q == '0);

  // ERROR LOG
  err_event_t err_d_s1;

  always_comb begin
    err_d_s1       = '0;
    err_d_s1.valid = lookup_valid_q && (lookup_s1.hit == HIT_BAD_TYPE);
    err_d_s1.code  = ERR_SNOOP_TYPE;
    err_d_s1.addr  = ac_addr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_reg_err_q <= '0;
    end else if (err_d_s1.valid || snp_reg_err_q.valid) begin
      snp_reg_err_q <= err_d_s1;
    end
  end

endmodule
