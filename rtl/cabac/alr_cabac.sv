// S4 entropy coder and stream output. For the CTU of tokens_i[4] the
// binarizer turns SAO parameters, CU records and coefficients into bin
// commands, which a FIFO hands to the arithmetic coder at one command a
// cycle. The first CTU of a row also starts the header generator, and the NAL
// path merges header and slice data bytes, adds emulation prevention and fills
// the output FIFO, which feeds the AXI4-Stream and stream ring writers.
`include "alr_assert.svh"

module alr_cabac
  import alr_pkg::*;
  import alr_cabac_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    // Syntax, coefficients and SAO parameters
    output logic                                        syn_rd_valid_o,
    output logic                [                  1:0] syn_rd_bank_o,
    output logic                [                  3:0] syn_rd_idx_o,
    input  alr_pkg::cu_syn_t                            syn_rd_cu_i,
    input  alr_pkg::ctu_syn_t   [alr_pkg::SynBanks-1:0] ctu_syn_i,
    output logic                                        coef_rd_valid_o,
    output alr_pkg::coef_rd_t                           coef_rd_o,
    input  alr_pkg::coef_sb_t                           coef_rd_data_i,
    input  alr_pkg::sao_param_t [alr_pkg::SaoBanks-1:0] sao_param_i,

    // Stream output
    output logic [alr_pkg::AxisDataW-1:0] m_axis_tdata_o,
    output logic [alr_pkg::AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                          m_axis_tlast_o,
    output logic                          m_axis_tuser_o,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,

    // Stream ring writes
    output logic                         ring_wr_req_valid_o,
    input  logic                         ring_wr_req_ready_i,
    output alr_pkg::mem_wr_req_t         ring_wr_req_o,
    output logic                         ring_wr_beat_valid_o,
    input  logic                         ring_wr_beat_ready_i,
    output alr_pkg::mem_wr_beat_t        ring_wr_beat_o,
    input  logic                         ring_wr_resp_valid_i,
    input  logic                         ring_wr_resp_err_i,
    input  logic                  [31:0] ring_rdptr_i,
    output logic                  [31:0] ring_wrptr_o,
    output logic                         ring_err_o,

    // Status
    output logic               ctu_bits_valid_o,
    output alr_pkg::ctu_bits_t ctu_bits_o,
    output logic               row_done_o,
    output logic               out_idle_o
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned BinFifoDepth = 32;
  localparam int unsigned OutFifoDepth = 8;

  // Slot control
  // Only some fields of this shared record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_token_t                token_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      busy_q;
  logic                      coder_done_q;
  logic                      hdr_done_q;
  logic       [        23:0] coder_bits_q;
  logic       [SlotCntW-1:0] cycles_q;
  logic                      ctu_start;
  logic                      row_first;
  logic                      ctu_finish;

  ctu_token_t                s4_token;

  assign s4_token  = tokens_i[NumStages-1];
  assign ctu_start = slot_start_i && s4_token.valid && !clear_i;
  assign row_first = (s4_token.ctu_x == '0);

  // Header generator
  logic             hdr_busy;
  logic             hdr_done;
  logic      [15:0] hdr_bytes;
  logic             hdr_byte_valid;
  logic             hdr_byte_ready;
  nal_byte_t        hdr_byte;

  alr_cabac_hdr u_hdr (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .cfg_i       (cfg_i),
      .start_i     (ctu_start && row_first),
      .param_sets_i(s4_token.frame_first && cfg_i.idr),
      .au_first_i  (s4_token.frame_first),
      .row_i       (s4_token.ctu_y),
      .busy_o      (hdr_busy),
      .done_o      (hdr_done),
      .bytes_o     (hdr_bytes),
      .byte_valid_o(hdr_byte_valid),
      .byte_ready_i(hdr_byte_ready),
      .byte_o      (hdr_byte)
  );

  // Binarizer; bank 3 never occurs and reads as empty
  logic [4:0] num_cu;

  assign num_cu = (s4_token.syn_bank < 2'(SynBanks)) ? ctu_syn_i[s4_token.syn_bank].num_cu : '0;

  logic     bin_busy;
  logic     bin_cmd_valid;
  logic     bin_cmd_ready;
  bin_cmd_t bin_cmd;

  alr_cabac_bin u_bin (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear_i),
      .cfg_i          (cfg_i),
      .start_i        (ctu_start),
      .token_i        (s4_token),
      .num_cu_i       (num_cu),
      .sao_i          (sao_param_i[token_q.sao_bank]),
      .busy_o         (bin_busy),
      .syn_rd_valid_o (syn_rd_valid_o),
      .syn_rd_idx_o   (syn_rd_idx_o),
      .syn_rd_cu_i    (syn_rd_cu_i),
      .coef_rd_valid_o(coef_rd_valid_o),
      .coef_rd_o      (coef_rd_o),
      .coef_rd_data_i (coef_rd_data_i),
      .cmd_valid_o    (bin_cmd_valid),
      .cmd_ready_i    (bin_cmd_ready),
      .cmd_o          (bin_cmd)
  );

  assign syn_rd_bank_o = token_q.syn_bank;

  // Bin FIFO
  logic                                  coder_cmd_valid;
  logic                                  coder_cmd_ready;
  bin_cmd_t                              coder_cmd;
  // The FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(BinFifoDepth+1)-1:0] bin_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  alr_fifo #(
      .Width($bits(bin_cmd_t)),
      .Depth(BinFifoDepth)
  ) u_bin_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(bin_cmd_valid),
      .push_ready_o(bin_cmd_ready),
      .push_data_i (bin_cmd),
      .pop_valid_o (coder_cmd_valid),
      .pop_ready_i (coder_cmd_ready),
      .pop_data_o  (coder_cmd),
      .count_o     (bin_fifo_count)
  );

  // Arithmetic coder
  logic              evt_valid;
  logic              evt_ready;
  coder_evt_t        evt;
  logic              coder_ctu_done;
  logic       [23:0] coder_ctu_bits;
  logic              coder_idle;

  alr_cabac_arith u_arith (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear_i),
      .init_p_slice_i(cfg_i.slice_type == SliceP),
      .slice_qp_i    (cfg_i.init_qp),
      .cmd_valid_i   (coder_cmd_valid),
      .cmd_ready_o   (coder_cmd_ready),
      .cmd_i         (coder_cmd),
      .evt_valid_o   (evt_valid),
      .evt_ready_i   (evt_ready),
      .evt_o         (evt),
      .ctu_done_o    (coder_ctu_done),
      .ctu_bits_o    (coder_ctu_bits),
      .idle_o        (coder_idle)
  );

  // NAL path
  logic      word_valid;
  logic      word_ready;
  out_word_t word;
  logic      nal_idle;

  alr_cabac_nal u_nal (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .hdr_valid_i (hdr_byte_valid),
      .hdr_ready_o (hdr_byte_ready),
      .hdr_i       (hdr_byte),
      .evt_valid_i (evt_valid),
      .evt_ready_o (evt_ready),
      .evt_i       (evt),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready),
      .word_o      (word),
      .idle_o      (nal_idle)
  );

  // Output FIFO, popped when every enabled writer has its word
  logic                                   head_valid;
  out_word_t                              head;
  logic                                   head_pop;
  // The FIFO fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(OutFifoDepth+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   axis_taken_q;
  logic                                   ring_taken_q;
  logic                                   axis_load;
  logic                                   ring_word_done;

  alr_fifo #(
      .Width($bits(out_word_t)),
      .Depth(OutFifoDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(word_valid),
      .push_ready_o(word_ready),
      .push_data_i (word),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (out_count)
  );

  assign head_pop = head_valid && (!cfg_i.stream_en || axis_taken_q || axis_load) &&
                    (!cfg_i.ring_en || ring_taken_q || ring_word_done);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      axis_taken_q <= 1'b0;
      ring_taken_q <= 1'b0;
    end else if (clear_i || head_pop) begin
      axis_taken_q <= 1'b0;
      ring_taken_q <= 1'b0;
    end else begin
      if (axis_load) axis_taken_q <= 1'b1;
      if (ring_word_done) ring_taken_q <= 1'b1;
    end
  end

  // Writers
  logic axis_row_evt;
  logic axis_idle;
  logic ring_row_evt;
  logic ring_idle;

  alr_cabac_axis u_axis (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .enable_i    (cfg_i.stream_en),
      .head_valid_i(head_valid && !axis_taken_q),
      .head_i      (head),
      .load_o      (axis_load),
      .tdata_o     (m_axis_tdata_o),
      .tkeep_o     (m_axis_tkeep_o),
      .tlast_o     (m_axis_tlast_o),
      .tuser_o     (m_axis_tuser_o),
      .tvalid_o    (m_axis_tvalid_o),
      .tready_i    (m_axis_tready_i),
      .row_evt_o   (axis_row_evt),
      .idle_o      (axis_idle)
  );

  alr_cabac_ring u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .enable_i    (cfg_i.ring_en),
      .base_i      (cfg_i.ring_base),
      .size_i      (cfg_i.ring_size),
      .restart_i   (cfg_i.ring_restart),
      .rdptr_i     (ring_rdptr_i),
      .head_valid_i(head_valid && !ring_taken_q),
      .head_i      (head),
      .word_done_o (ring_word_done),
      .req_valid_o (ring_wr_req_valid_o),
      .req_ready_i (ring_wr_req_ready_i),
      .req_o       (ring_wr_req_o),
      .beat_valid_o(ring_wr_beat_valid_o),
      .beat_ready_i(ring_wr_beat_ready_i),
      .beat_o      (ring_wr_beat_o),
      .resp_valid_i(ring_wr_resp_valid_i),
      .resp_err_i  (ring_wr_resp_err_i),
      .wrptr_o     (ring_wrptr_o),
      .err_o       (ring_err_o),
      .row_evt_o   (ring_row_evt),
      .idle_o      (ring_idle)
  );

  // Row done once the segment's last word has left on every enabled output
  logic [3:0] axis_rows_q;
  logic [3:0] ring_rows_q;
  logic       row_done_q;
  logic       axis_evt;
  logic       ring_evt;
  logic [3:0] axis_rows;
  logic [3:0] ring_rows;
  logic       row_fire;

  assign axis_evt  = cfg_i.stream_en ? axis_row_evt : (head_pop && head.row_end);
  assign ring_evt  = cfg_i.ring_en ? ring_row_evt : (head_pop && head.row_end);
  assign axis_rows = axis_rows_q + 4'(axis_evt);
  assign ring_rows = ring_rows_q + 4'(ring_evt);
  assign row_fire  = (axis_rows != '0) && (ring_rows != '0);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      axis_rows_q <= '0;
      ring_rows_q <= '0;
      row_done_q  <= 1'b0;
    end else if (clear_i) begin
      axis_rows_q <= '0;
      ring_rows_q <= '0;
      row_done_q  <= 1'b0;
    end else begin
      axis_rows_q <= axis_rows - 4'(row_fire);
      ring_rows_q <= ring_rows - 4'(row_fire);
      row_done_q  <= row_fire;
    end
  end

  assign row_done_o = row_done_q;

  // CTU done and bits
  assign ctu_finish = busy_q && coder_done_q && hdr_done_q && !bin_busy;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
      busy_q <= 1'b0;
      coder_done_q <= 1'b0;
      hdr_done_q <= 1'b0;
      coder_bits_q <= '0;
      cycles_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      coder_done_q <= 1'b0;
      hdr_done_q <= 1'b0;
    end else if (ctu_start) begin
      token_q <= s4_token;
      busy_q <= 1'b1;
      coder_done_q <= 1'b0;
      hdr_done_q <= !row_first;
      cycles_q <= SlotCntW'(1);
    end else if (busy_q) begin
      cycles_q <= cycles_q + SlotCntW'(1);
      if (coder_ctu_done) begin
        coder_done_q <= 1'b1;
        coder_bits_q <= coder_ctu_bits;
      end
      if (hdr_done) begin
        hdr_done_q <= 1'b1;
      end
      if (ctu_finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign done_o = ctu_finish;
  assign ctu_bits_valid_o = ctu_finish;
  assign ctu_bits_o.ctu_idx = token_q.ctu_idx;
  assign ctu_bits_o.bits = 32'(coder_bits_q) +
                           ((token_q.ctu_x == '0) ? {13'd0, hdr_bytes, 3'd0} : 32'd0);

  assign out_idle_o = !head_valid && ring_idle && axis_idle && nal_idle && coder_idle &&
                      !hdr_busy && !bin_busy && !coder_cmd_valid && !busy_q;

`ifndef SYNTHESIS
  // Cycles per CTU for the throughput reports
  always_ff @(posedge clk_i) begin
    if (ctu_finish && $test$plusargs("alr_cycle_log")) begin
      $display("alr_cabac: ctu %0d cycles %0d bits %0d", token_q.ctu_idx, cycles_q,
               ctu_bits_o.bits);
    end
  end
`endif

  `ALR_ASSERT(cabac_start_idle, ctu_start |-> !busy_q)
  `ALR_ASSERT(cabac_coder_done_once, coder_ctu_done |-> busy_q && !coder_done_q)
  `ALR_ASSERT(cabac_done_pulse, done_o |=> !done_o)
  `ALR_ASSERT(cabac_rows_bound, axis_rows_q != 4'hF && ring_rows_q != 4'hF)
  `ALR_ASSERT_KNOWN(cabac_done_known, done_o)
  `ALR_ASSERT_KNOWN(cabac_axis_valid_known, m_axis_tvalid_o)
  `ALR_ASSERT_HANDSHAKE(cabac_axis, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o})
  `ALR_COVER(cabac_both_outputs, cfg_i.stream_en && cfg_i.ring_en && head_pop)

endmodule
