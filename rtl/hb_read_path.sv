// Read path: hazard check, ReadOnce issue and the per-ID reorder buffer.
module hb_read_path
  import hb_pkg::*;
  import hb_rdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DECODED READS FROM INGRESS
    input  logic    [NUM_PORTS-1:0] ing_rdp_req_valid_q,
    input  rd_req_t [NUM_PORTS-1:0] ing_rdp_req_q,
    output logic    [NUM_PORTS-1:0] rdp_ing_req_ready_s0,

    // LINE BUFFER HAZARDS
    input  logic           [NUM_LINES-1:0] lb_rdp_line_held_s0,
    input  line_addr_vec_t                 lb_rdp_line_addr_q,
    output logic           [NUM_LINES-1:0] rdp_lb_line_close_s0,
    output rd_line_t       [NUM_PORTS-1:0] rdp_lb_wait_q,

    // ACE ENGINE
    output logic     rdp_ace_ar_valid_q,
    output rd_ar_t   rdp_ace_ar_q,
    input  logic     ace_rdp_ar_ready_s0,
    input  logic     ace_rdp_r_valid_q,
    input  rd_beat_t ace_rdp_r_q,
    // Only the line addresses of the engine requests are compared
    // verilator lint_off UNUSEDSIGNAL
    input  own_req_t lb_ace_own_q,
    input  wr_req_t  lb_ace_wr_q,
    // verilator lint_on UNUSEDSIGNAL
    output logic     rdp_ace_own_hold_s0,
    output logic     rdp_ace_wr_hold_s0,

    // DEVICE R
    output logic [NUM_PORTS-1:0]                 dev_rvalid,
    input  logic [NUM_PORTS-1:0]                 dev_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] dev_rdata,
    output logic [NUM_PORTS-1:0][           1:0] dev_rresp,
    output logic [NUM_PORTS-1:0]                 dev_rlast,

    // STATUS
    output logic       [NUM_PORTS-1:0] rdp_reg_port_busy_s0,
    output err_event_t                 rdp_reg_err_q,
    output err_count_t                 rdp_reg_err_count_q    // events behind the record
);

  localparam int unsigned RAM_WORDS = NUM_RD_SLOTS * WORDS_PER_LINE;
  localparam int unsigned SLOT_ADDR_W = RD_SLOT_W + WORD_IDX_W;
  localparam int unsigned PORT_SLOT_LIMIT = NUM_RD_SLOTS - NUM_RD_SLOTS / 4;
  localparam int unsigned PORT_SLOT_W = $clog2(NUM_RD_SLOTS + 1);

  // SLOT TABLE
  logic [NUM_RD_SLOTS-1:0] slot_all_valid_q;
  logic [NUM_RD_SLOTS-1:0] slot_all_head_s0;
  rdp_piece_vec_t slot_all_piece_q;
  logic [NUM_RD_SLOTS-1:0][BEAT_CNT_W-1:0] slot_all_received_q;  // ACE beats written
  axi_resp_e [NUM_RD_SLOTS-1:0][LINE_BYTES-1:0] slot_all_resp_q;  // per beat, at its line offset
  logic [NUM_RD_SLOTS-1:0] slot_ace_busy_q;  // read open at the interconnect
  logic [NUM_RD_SLOTS-1:0][LINE_OFS_W-1:0] slot_ofs_q;  // offset of the next ACE beat
  logic [NUM_RD_SLOTS-1:0][NUM_RD_SLOTS-1:0] slot_dep_q;  // older slots of the same port and ID

  // PIECE GENERATORS
  logic [NUM_PORTS-1:0] split_piece_valid_s0;
  rdp_piece_t [NUM_PORTS-1:0] split_piece_s0;
  logic [NUM_PORTS-1:0] split_piece_take_s0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_split
    hb_rdp_split u_split (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ing_rdp_req_valid_q (ing_rdp_req_valid_q[p]),
        .ing_rdp_req_q       (ing_rdp_req_q[p]),
        .rdp_ing_req_ready_s0(rdp_ing_req_ready_s0[p]),
        .split_piece_valid_s0(split_piece_valid_s0[p]),
        .split_piece_s0      (split_piece_s0[p]),
        .split_piece_take_s0 (split_piece_take_s0[p])
    );
  end

  // HAZARD LOOKUP
  // Every held line counts, of either coherence kind, and the compare runs on
  // flop state only.
  logic [NUM_PORTS-1:0][NUM_LINES-1:0] hit_s0;
  logic [NUM_PORTS-1:0]                hazard_s0;
  logic [NUM_PORTS-1:0]                bus_piece_s0;

  always_comb begin
    rdp_lb_line_close_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bus_piece_s0[p] = split_piece_valid_s0[p] && !split_piece_s0[p].err;
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        hit_s0[p][l] = lb_rdp_line_held_s0[l]
            && (lb_rdp_line_addr_q[l] == split_piece_s0[p].line_addr);
      end
      hazard_s0[p] = (hit_s0[p] != '0);
      if (bus_piece_s0[p]) rdp_lb_line_close_s0 |= hit_s0[p];
    end
  end

  // FREE SLOT
  logic                 free_any_s0;
  logic [RD_SLOT_W-1:0] free_slot_s0;

  always_comb begin
    free_any_s0  = 1'b0;
    free_slot_s0 = '0;
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      if (!slot_all_valid_q[s] && !free_any_s0) begin
        free_any_s0  = 1'b1;
        free_slot_s0 = RD_SLOT_W'(s);
      end
    end
  end

  // PORT ARBITRATION
  logic                        ar_free_s0;
  logic       [ NUM_PORTS-1:0] ready_s0;
  logic       [PORT_IDX_W-1:0] priority_port_q;
  logic       [ NUM_PORTS-1:0] grant_s0;
  logic       [PORT_IDX_W-1:0] grant_port_s0;
  logic                        alloc_s0;
  rdp_piece_t                  alloc_piece_s0;

  assign ar_free_s0 = !rdp_ace_ar_valid_q || ace_rdp_ar_ready_s0;

  // SLOTS PER PORT
  // A port holds at most PORT_SLOT_LIMIT slots, so a device that keeps RREADY
  // low cannot take every slot and stop the reads of the other port.
  logic [NUM_PORTS-1:0][PORT_SLOT_W-1:0] port_slots_q;
  logic [NUM_PORTS-1:0]                  port_room_s0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_room
    assign port_room_s0[p] = (port_slots_q[p] < PORT_SLOT_W'(PORT_SLOT_LIMIT));
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ready_s0[p] = split_piece_valid_s0[p] && free_any_s0 && port_room_s0[p]
          && (split_piece_s0[p].err || (!hazard_s0[p] && ar_free_s0));
    end
  end

  always_comb begin
    grant_s0 = '0;
    grant_port_s0 = priority_port_q;
    if (ready_s0[priority_port_q]) begin
      grant_s0[priority_port_q] = 1'b1;
    end else if (ready_s0[~priority_port_q]) begin
      grant_s0[~priority_port_q] = 1'b1;
      grant_port_s0 = ~priority_port_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_port_q <= '0;
    end else if (grant_s0 != '0) begin
      priority_port_q <= ~grant_port_s0;
    end
  end

  assign split_piece_take_s0 = grant_s0;
  assign alloc_s0 = (grant_s0 != '0);

  always_comb begin
    alloc_piece_s0 = split_piece_s0[grant_port_s0];
    alloc_piece_s0.port = grant_port_s0;
  end

  // WAITING READS
  // A read that found its line held keeps the address closed to new lines
  // until it is issued, so rotating writes cannot take the line again first.
  logic [NUM_PORTS-1:0] wait_valid_d_s0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      wait_valid_d_s0[p] = bus_piece_s0[p] && !grant_s0[p]
          && (hazard_s0[p] || rdp_lb_wait_q[p].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_lb_wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        rdp_lb_wait_q[p].valid <= wait_valid_d_s0[p];
        if (wait_valid_d_s0[p]) rdp_lb_wait_q[p].line_addr <= split_piece_s0[p].line_addr;
      end
    end
  end

  // AR REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_ace_ar_valid_q <= 1'b0;
      rdp_ace_ar_q       <= '0;
    end else begin
      if (alloc_s0 && !alloc_piece_s0.err) begin
        rdp_ace_ar_valid_q <= 1'b1;
        rdp_ace_ar_q.slot <= free_slot_s0;
        rdp_ace_ar_q.addr <= {alloc_piece_s0.line_addr, alloc_piece_s0.first_ofs};
        rdp_ace_ar_q.len <= alloc_piece_s0.beats_m1;
        rdp_ace_ar_q.size <= alloc_piece_s0.size;
        rdp_ace_ar_q.burst <= alloc_piece_s0.ace_burst;
        rdp_ace_ar_q.coherent <= alloc_piece_s0.coherent;
      end else if (ace_rdp_ar_ready_s0) begin
        rdp_ace_ar_valid_q <= 1'b0;
      end
    end
  end

  // R BEATS INTO THE SLOTS
  // An ACE beat has the size and address of its device beat, so it writes
  // only its own byte lanes of the slot word. Its response is kept at its
  // line offset, because narrow beats of one word can answer differently.
  logic                        beat_ok_s0;
  logic       [ RD_SLOT_W-1:0] beat_slot_s0;
  logic       [LINE_OFS_W-1:0] beat_ofs_s0;
  logic       [WORD_IDX_W-1:0] beat_word_s0;
  logic       [BEAT_CNT_W-1:0] beat_index_s0;
  logic       [ACE_STRB_W-1:0] beat_lanes_s0;
  // verilator lint_off UNUSEDSIGNAL
  rdp_piece_t                  beat_piece_s0;  // fields for lanes and the error log only
  // verilator lint_on UNUSEDSIGNAL

  assign beat_slot_s0  = ace_rdp_r_q.slot;
  assign beat_piece_s0 = slot_all_piece_q[beat_slot_s0];
  assign beat_ofs_s0   = slot_ofs_q[beat_slot_s0];
  assign beat_word_s0  = beat_ofs_s0[LINE_OFS_W-1:ACE_WORD_SIZE];
  assign beat_index_s0 = slot_all_received_q[beat_slot_s0];
  assign beat_lanes_s0 = beat_lanes(beat_ofs_s0[ACE_WORD_SIZE-1:0], beat_piece_s0.size);
  assign beat_ok_s0    = ace_rdp_r_valid_q && slot_ace_busy_q[beat_slot_s0];

  // OUTPUT ENGINES
  logic [ NUM_PORTS-1:0]                  out_ram_rd_valid_s0;
  logic [ NUM_PORTS-1:0][SLOT_ADDR_W-1:0] out_ram_rd_addr_s0;
  logic [ NUM_PORTS-1:0]                  ram_out_rd_grant_s0;
  logic [ACE_DATA_W-1:0]                  ram_rd_data_s1;
  logic [ NUM_PORTS-1:0]                  out_slot_done_s0;
  logic [ NUM_PORTS-1:0][  RD_SLOT_W-1:0] out_slot_done_idx_s0;
  logic [ NUM_PORTS-1:0]                  out_fatal_s0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
    hb_rdp_out #(
        .PORT(p)
    ) u_out (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slot_all_valid_q    (slot_all_valid_q),
        .slot_all_head_s0    (slot_all_head_s0),
        .slot_all_piece_q    (slot_all_piece_q),
        .slot_all_received_q (slot_all_received_q),
        .slot_all_resp_q     (slot_all_resp_q),
        .beat_out_valid_s0   (beat_ok_s0),
        .beat_out_slot_s0    (beat_slot_s0),
        .beat_out_word_s0    (beat_word_s0),
        .beat_out_index_s0   (beat_index_s0),
        .beat_out_data_s0    (ace_rdp_r_q.data),
        .beat_out_resp_s0    (ace_rdp_r_q.resp),
        .out_ram_rd_valid_s0 (out_ram_rd_valid_s0[p]),
        .out_ram_rd_addr_s0  (out_ram_rd_addr_s0[p]),
        .ram_out_rd_grant_s0 (ram_out_rd_grant_s0[p]),
        .ram_out_rd_data_s1  (ram_rd_data_s1),
        .dev_rvalid          (dev_rvalid[p]),
        .dev_rready          (dev_rready[p]),
        .dev_rid             (dev_rid[p]),
        .dev_rdata           (dev_rdata[p]),
        .dev_rresp           (dev_rresp[p]),
        .dev_rlast           (dev_rlast[p]),
        .out_slot_done_s0    (out_slot_done_s0[p]),
        .out_slot_done_idx_s0(out_slot_done_idx_s0[p]),
        .out_fatal_s0        (out_fatal_s0[p])
    );
  end

  // SLOT RAM
  logic                   ram_prio_q;
  logic                   ram_rd_en_s0;
  logic [SLOT_ADDR_W-1:0] ram_rd_addr_s0;

  always_comb begin
    ram_out_rd_grant_s0 = '0;
    if (out_ram_rd_valid_s0[ram_prio_q]) begin
      ram_out_rd_grant_s0[ram_prio_q] = 1'b1;
    end else if (out_ram_rd_valid_s0[!ram_prio_q]) begin
      ram_out_rd_grant_s0[!ram_prio_q] = 1'b1;
    end
  end

  assign ram_rd_en_s0   = (out_ram_rd_valid_s0 != '0);
  assign ram_rd_addr_s0 = out_ram_rd_addr_s0[ram_out_rd_grant_s0[1]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_prio_q <= 1'b0;
    end else if (out_ram_rd_valid_s0 == '1) begin
      ram_prio_q <= !ram_prio_q;
    end
  end

  hb_ram_2p #(
      .DEPTH(RAM_WORDS),
      .WIDTH(ACE_DATA_W)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (beat_ok_s0),
      .wr_addr({beat_slot_s0, beat_word_s0}),
      .wr_be  (beat_lanes_s0),
      .wr_data(ace_rdp_r_q.data),
      .rd_en  (ram_rd_en_s0),
      .rd_addr(ram_rd_addr_s0),
      .rd_data(ram_rd_data_s1)
  );

  // SLOT COUNT PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_slots
    logic port_alloc_s0;

    assign port_alloc_s0 = alloc_s0 && (grant_port_s0 == PORT_IDX_W'(p));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_slots_q[p] <= '0;
      end else if (port_alloc_s0 != out_slot_done_s0[p]) begin
        port_slots_q[p] <= port_alloc_s0 ? port_slots_q[p] + 1'b1 : port_slots_q[p] - 1'b1;
      end
    end
  end

  // SLOT UPDATES
  logic [NUM_RD_SLOTS-1:0] done_s0;
  logic [NUM_RD_SLOTS-1:0] same_stream_s0;

  always_comb begin
    done_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (out_slot_done_s0[p]) done_s0[out_slot_done_idx_s0[p]] = 1'b1;
    end
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      same_stream_s0[s] = slot_all_valid_q[s] && !done_s0[s]
          && (slot_all_piece_q[s].port == alloc_piece_s0.port)
          && (slot_all_piece_q[s].id == alloc_piece_s0.id);
      slot_all_head_s0[s] = slot_all_valid_q[s] && (slot_dep_q[s] == '0);
    end
  end

  for (genvar s = 0; s < NUM_RD_SLOTS; s++) begin : g_slot
    logic alloc_here_s0;
    logic beat_here_s0;

    assign alloc_here_s0 = alloc_s0 && (free_slot_s0 == RD_SLOT_W'(s));
    assign beat_here_s0  = beat_ok_s0 && (beat_slot_s0 == RD_SLOT_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_all_valid_q[s]    <= 1'b0;
        slot_all_piece_q[s]    <= '0;
        slot_all_received_q[s] <= '0;
        slot_ace_busy_q[s]     <= 1'b0;
        slot_ofs_q[s]          <= '0;
        slot_dep_q[s]          <= '0;
        for (int unsigned b = 0; b < LINE_BYTES; b++) begin
          slot_all_resp_q[s][b] <= RESP_OKAY;
        end
      end else begin
        if (alloc_here_s0 || done_s0[s]) begin
          slot_all_valid_q[s] <= alloc_here_s0;
        end
        if (alloc_here_s0) begin
          slot_all_piece_q[s] <= alloc_piece_s0;
          slot_dep_q[s]       <= same_stream_s0;
        end else if ((slot_dep_q[s] & done_s0) != '0) begin
          slot_dep_q[s] <= slot_dep_q[s] & ~done_s0;
        end

        if (alloc_here_s0) begin
          slot_all_received_q[s] <= '0;
          slot_ace_busy_q[s]     <= !alloc_piece_s0.err;
          slot_ofs_q[s]          <= alloc_piece_s0.first_ofs;
        end else if (beat_here_s0) begin
          slot_all_received_q[s] <= beat_index_s0 + 1'b1;
          slot_all_resp_q[s][beat_ofs_s0] <= ace_rdp_r_q.resp;
          slot_ofs_q[s] <= next_ofs(beat_ofs_s0, beat_piece_s0.size, beat_piece_s0.wrap_mask);
          if (ace_rdp_r_q.last) slot_ace_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // LINE INTERLOCK FOR THE ACE ENGINE
  // An ownership request or write for a line waits while a read of that line
  // is open at the interconnect. Sixteen compares per channel on the engine's
  // request registers cost less than a per-line vector.
  always_comb begin
    rdp_ace_own_hold_s0 = 1'b0;
    rdp_ace_wr_hold_s0  = 1'b0;
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      if (slot_ace_busy_q[s] && (slot_all_piece_q[s].line_addr == lb_ace_own_q.line_addr)) begin
        rdp_ace_own_hold_s0 = 1'b1;
      end
      if (slot_ace_busy_q[s] && (slot_all_piece_q[s].line_addr == lb_ace_wr_q.line_addr)) begin
        rdp_ace_wr_hold_s0 = 1'b1;
      end
    end
  end

  // PORT BUSY FOR THE DRAIN
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rdp_reg_port_busy_s0[p] = bus_piece_s0[p];
      for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
        if (slot_ace_busy_q[s] && (slot_all_piece_q[s].port == PORT_IDX_W'(p))) begin
          rdp_reg_port_busy_s0[p] = 1'b1;
        end
      end
    end
  end

  // ERROR LOG
  // A fatal state wins the record over a read error response of the same
  // cycle, and the count carries both.
  logic fatal_logged_q;
  logic fatal_new_s0;
  logic resp_err_s0;
  logic err_en_s0;

  assign fatal_new_s0 = (out_fatal_s0 != '0) && !fatal_logged_q;
  assign resp_err_s0  = beat_ok_s0 && ace_rdp_r_q.resp[1];
  assign err_en_s0    = fatal_new_s0 || resp_err_s0 || rdp_reg_err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_reg_err_q  <= '0;
      fatal_logged_q <= 1'b0;
    end else if (err_en_s0) begin
      rdp_reg_err_q <= '0;
      if (fatal_new_s0) begin
        rdp_reg_err_q.valid <= 1'b1;
        rdp_reg_err_q.code  <= ERR_FATAL_STATE;
        fatal_logged_q      <= 1'b1;
      end else if (resp_err_s0) begin
        rdp_reg_err_q.valid <= 1'b1;
        rdp_reg_err_q.code  <= ERR_READ_RESP;
        rdp_reg_err_q.port  <= beat_piece_s0.port;
        rdp_reg_err_q.id    <= beat_piece_s0.id;
        rdp_reg_err_q.addr  <= {beat_piece_s0.line_addr, beat_ofs_s0};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_reg_err_count_q <= '0;
    end else if (err_en_s0) begin
      rdp_reg_err_count_q <= ERR_INC_W'(fatal_new_s0) + ERR_INC_W'(resp_err_s0);
    end
  end

endmodule
