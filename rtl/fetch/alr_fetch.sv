// S0 unit: the AXI4 master of the block, the source CTU banks, both search
// rings and the write arbiter. Each CTU's reads are walked as row jobs by the
// sequencer, unpacked into groups of 8 samples with edge padding, and written
// to the source bank, the rings or the CTU facts. Readers in later stages use
// the banks and rings through their own ports while S0 fills the next ones.
`include "alr_assert.svh"

module alr_fetch
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  alr_pkg::frame_cfg_t cfg_i,
    input  logic                frame_start_i,
    input  logic                slot_start_i,
    input  alr_pkg::token_vec_t tokens_i,
    output logic                done_o,

    // AXI4 master
    output logic [  alr_pkg::AxiIdW-1:0] m_axi_awid_o,
    output logic [alr_pkg::AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ alr_pkg::AxiLenW-1:0] m_axi_awlen_o,
    output logic [                  2:0] m_axi_awsize_o,
    output logic [                  1:0] m_axi_awburst_o,
    output logic [                  3:0] m_axi_awcache_o,
    output logic [                  2:0] m_axi_awprot_o,
    output logic                         m_axi_awvalid_o,
    input  logic                         m_axi_awready_i,
    output logic [alr_pkg::AxiDataW-1:0] m_axi_wdata_o,
    output logic [alr_pkg::AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                         m_axi_wlast_o,
    output logic                         m_axi_wvalid_o,
    input  logic                         m_axi_wready_i,
    input  logic [  alr_pkg::AxiIdW-1:0] m_axi_bid_i,
    input  logic [                  1:0] m_axi_bresp_i,
    input  logic                         m_axi_bvalid_i,
    output logic                         m_axi_bready_o,
    output logic [  alr_pkg::AxiIdW-1:0] m_axi_arid_o,
    output logic [alr_pkg::AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ alr_pkg::AxiLenW-1:0] m_axi_arlen_o,
    output logic [                  2:0] m_axi_arsize_o,
    output logic [                  1:0] m_axi_arburst_o,
    output logic [                  3:0] m_axi_arcache_o,
    output logic [                  2:0] m_axi_arprot_o,
    output logic                         m_axi_arvalid_o,
    input  logic                         m_axi_arready_i,
    input  logic [  alr_pkg::AxiIdW-1:0] m_axi_rid_i,
    input  logic [alr_pkg::AxiDataW-1:0] m_axi_rdata_i,
    input  logic [                  1:0] m_axi_rresp_i,
    input  logic                         m_axi_rlast_i,
    input  logic                         m_axi_rvalid_i,
    output logic                         m_axi_rready_o,

    // Source CTU: broadcast in S1, random access in S2 and S3
    output logic              src_s1_valid_o,
    output alr_pkg::src_row_t src_s1_o,
    input  logic              src_md_rd_valid_i,
    input  alr_pkg::src_rd_t  src_md_rd_i,
    output logic              src_md_data_valid_o,
    output alr_pkg::pix_row_t src_md_data_o,
    input  logic              src_fme_rd_valid_i,
    input  alr_pkg::src_rd_t  src_fme_rd_i,
    output logic              src_fme_data_valid_o,
    output alr_pkg::pix_row_t src_fme_data_o,
    input  logic              src_lf_rd_valid_i,
    input  alr_pkg::src_rd_t  src_lf_rd_i,
    output logic              src_lf_data_valid_o,
    output alr_pkg::pix_row_t src_lf_data_o,

    // Search rings
    input  logic                ringa_rd_valid_i,
    input  alr_pkg::ringa_rd_t  ringa_rd_i,
    output logic                ringa_data_valid_o,
    output alr_pkg::ringa_seg_t ringa_data_o,
    input  logic                ringa_release_i,
    input  logic                ringb_rd_valid_i,
    input  alr_pkg::ringb_rd_t  ringb_rd_i,
    output logic                ringb_data_valid_o,
    output alr_pkg::ringb_seg_t ringb_data_o,
    input  logic                ringb_release_i,

    // CTU facts for S1 and S2, and the IME vector for the predictor
    output alr_pkg::ctu_info_t info_s1_o,
    output alr_pkg::ctu_info_t info_s2_o,
    input  logic               ime_res_valid_i,
    input  alr_pkg::mv_t       ime_ctu_mv_i,

    // Write clients
    input  logic                  lf_wr_req_valid_i,
    output logic                  lf_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t  lf_wr_req_i,
    input  logic                  lf_wr_beat_valid_i,
    output logic                  lf_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t lf_wr_beat_i,
    output logic                  lf_wr_resp_valid_o,
    output logic                  lf_wr_resp_err_o,
    input  logic                  md_wr_req_valid_i,
    output logic                  md_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t  md_wr_req_i,
    input  logic                  md_wr_beat_valid_i,
    output logic                  md_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t md_wr_beat_i,
    output logic                  md_wr_resp_valid_o,
    output logic                  md_wr_resp_err_o,
    input  logic                  cabac_wr_req_valid_i,
    output logic                  cabac_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t  cabac_wr_req_i,
    input  logic                  cabac_wr_beat_valid_i,
    output logic                  cabac_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t cabac_wr_beat_i,
    output logic                  cabac_wr_resp_valid_o,
    output logic                  cabac_wr_resp_err_o,

    // Status
    output logic wr_idle_o,
    output logic rd_err_o,
    output logic wr_err_o
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned JobDepth = 16;

  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic                          drain;
  logic                          unused_status;

  assign unused_status = ^{job_count, drain};

  // Sequencer
  logic                  job_valid;
  logic                  job_push_ready;
  job_t                  job;
  logic                  job_pop_valid;
  logic                  job_pop_ready;
  job_t                  job_head;
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  axi_req_t              rd_req;
  logic                  raw_valid;
  unit_t                 raw;
  logic                  sink_idle;
  logic                  alloc_valid;
  logic      [SlotW-1:0] alloc_base_a;
  logic      [SlotW-1:0] alloc_base_b;
  logic      [      2:0] alloc_phase;
  logic      [SlotW-1:0] alloc_count;
  logic                  alloc_reuse;
  row_move_t             alloc_move;
  row_move_t             alloc_chroma_move;
  logic      [      2:0] ringa_windows;
  logic      [      2:0] ringb_windows;
  logic      [SlotW-1:0] ringa_wr_ptr;
  logic      [SlotW-1:0] ringa_free;
  logic                  ringa_newest_valid;
  logic      [SlotW-1:0] ringa_newest_base;
  logic      [SlotW-1:0] ringb_wr_ptr;
  logic      [SlotW-1:0] ringb_free;
  logic                  ringb_newest_valid;
  logic      [SlotW-1:0] ringb_newest_base;

  alr_fetch_seq u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clear_i             (clear_i),
      .cfg_i               (cfg_i),
      .frame_start_i       (frame_start_i),
      .slot_start_i        (slot_start_i),
      .tokens_i            (tokens_i),
      .done_o              (done_o),
      .ime_res_valid_i     (ime_res_valid_i),
      .ime_ctu_mv_i        (ime_ctu_mv_i),
      .ringa_wr_ptr_i      (ringa_wr_ptr),
      .ringa_free_i        (ringa_free),
      .ringa_newest_valid_i(ringa_newest_valid),
      .ringa_newest_base_i (ringa_newest_base),
      .ringa_windows_i     (ringa_windows),
      .ringb_wr_ptr_i      (ringb_wr_ptr),
      .ringb_free_i        (ringb_free),
      .ringb_newest_valid_i(ringb_newest_valid),
      .ringb_newest_base_i (ringb_newest_base),
      .ringb_windows_i     (ringb_windows),
      .alloc_valid_o       (alloc_valid),
      .alloc_base_a_o      (alloc_base_a),
      .alloc_base_b_o      (alloc_base_b),
      .alloc_phase_o       (alloc_phase),
      .alloc_count_o       (alloc_count),
      .alloc_reuse_o       (alloc_reuse),
      .alloc_move_o        (alloc_move),
      .alloc_chroma_move_o (alloc_chroma_move),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_push_ready),
      .job_o               (job),
      .job_done_i          (job_pop_valid && job_pop_ready),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (rd_req_ready),
      .rd_req_o            (rd_req),
      .raw_valid_i         (raw_valid),
      .raw_i               (raw),
      .sink_idle_i         (sink_idle),
      .info_s1_o           (info_s1_o),
      .info_s2_o           (info_s2_o)
  );

  alr_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .push_valid_i(job_valid),
      .push_ready_o(job_push_ready),
      .push_data_i (job),
      .pop_valid_o (job_pop_valid),
      .pop_ready_i (job_pop_ready),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

  // AXI4 port stage and write arbiter
  logic                        beat_valid;
  logic                        beat_ready;
  logic         [AxiDataW-1:0] beat;
  logic                        wr_req_valid;
  logic                        wr_req_ready;
  axi_req_t                    wr_req;
  logic                        wr_beat_valid;
  logic                        wr_beat_ready;
  mem_wr_beat_t                wr_beat;
  logic                        wr_beat_last;
  logic                        wr_resp_valid;
  logic                        wr_resp_err;
  logic                        wr_busy;
  logic                        arb_idle;

  alr_fetch_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear_i),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(beat_valid),
      .rd_beat_ready_i(beat_ready),
      .rd_beat_o      (beat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_beat_last_o (wr_beat_last),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_err_o  (wr_resp_err),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .drain_o        (drain),
      .wr_busy_o      (wr_busy),
      .rd_err_o       (rd_err_o),
      .wr_err_o       (wr_err_o)
  );

  alr_fetch_wr_arb u_wr_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear_i),
      .req_valid_i    ({cabac_wr_req_valid_i, md_wr_req_valid_i, lf_wr_req_valid_i}),
      .req_ready_o    ({cabac_wr_req_ready_o, md_wr_req_ready_o, lf_wr_req_ready_o}),
      .req_i          ({cabac_wr_req_i, md_wr_req_i, lf_wr_req_i}),
      .beat_valid_i   ({cabac_wr_beat_valid_i, md_wr_beat_valid_i, lf_wr_beat_valid_i}),
      .beat_ready_o   ({cabac_wr_beat_ready_o, md_wr_beat_ready_o, lf_wr_beat_ready_o}),
      .beat_i         ({cabac_wr_beat_i, md_wr_beat_i, lf_wr_beat_i}),
      .resp_valid_o   ({cabac_wr_resp_valid_o, md_wr_resp_valid_o, lf_wr_resp_valid_o}),
      .resp_err_o     ({cabac_wr_resp_err_o, md_wr_resp_err_o, lf_wr_resp_err_o}),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_beat_o      (wr_beat),
      .wr_beat_last_i (wr_beat_last),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_err_i  (wr_resp_err),
      .idle_o         (arb_idle)
  );

  assign wr_idle_o = arb_idle && !wr_busy;

  // Beats into sample groups, then to their destinations
  logic                    unit_valid;
  logic                    unit_ready;
  unit_t                   unit;
  logic                    ringa_wr_valid;
  logic                    ringa_wr_ready;
  ring_wr_t                ringa_wr;
  logic                    ringb_wr_valid;
  logic                    ringb_wr_ready;
  ring_wr_t                ringb_wr;
  logic                    src_wr_valid;
  logic     [         1:0] src_wr_bank;
  logic     [SrcAddrW-1:0] src_wr_addr;
  logic     [SrcWordW-1:0] src_wr_data;
  logic                    above_valid;
  logic     [         1:0] above_bank;
  logic     [         3:0] above_group;
  logic     [   WordW-1:0] above_data;
  logic                    dispatch_idle;
  logic                    ringa_idle;
  logic                    ringb_idle;

  alr_fetch_unpack u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear_i),
      .job_valid_i (job_pop_valid),
      .job_ready_o (job_pop_ready),
      .job_i       (job_head),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .unit_valid_o(unit_valid),
      .unit_ready_i(unit_ready),
      .unit_o      (unit)
  );

  alr_fetch_dispatch u_dispatch (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear_i),
      .unit_valid_i (unit_valid),
      .unit_ready_o (unit_ready),
      .unit_i       (unit),
      .ringa_valid_o(ringa_wr_valid),
      .ringa_ready_i(ringa_wr_ready),
      .ringa_o      (ringa_wr),
      .ringb_valid_o(ringb_wr_valid),
      .ringb_ready_i(ringb_wr_ready),
      .ringb_o      (ringb_wr),
      .src_valid_o  (src_wr_valid),
      .src_bank_o   (src_wr_bank),
      .src_addr_o   (src_wr_addr),
      .src_data_o   (src_wr_data),
      .above_valid_o(above_valid),
      .above_bank_o (above_bank),
      .above_group_o(above_group),
      .above_data_o (above_data),
      .raw_valid_o  (raw_valid),
      .raw_o        (raw),
      .idle_o       (dispatch_idle)
  );

  assign sink_idle = dispatch_idle && ringa_idle && ringb_idle;

  // Search rings
  alr_fetch_ring #(
      .Slots(RingASlots),
      .RingB(1'b0)
  ) u_ring_a (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .clear_i            (clear_i),
      .alloc_valid_i      (alloc_valid),
      .alloc_base_i       (alloc_base_a),
      .alloc_phase_i      (alloc_phase),
      .alloc_count_i      (alloc_count),
      .alloc_reuse_i      (alloc_reuse),
      .alloc_move_i       (alloc_move),
      .alloc_chroma_move_i(alloc_chroma_move),
      .wr_ptr_o           (ringa_wr_ptr),
      .free_o             (ringa_free),
      .newest_valid_o     (ringa_newest_valid),
      .newest_base_o      (ringa_newest_base),
      .windows_o          (ringa_windows),
      .release_i          (ringa_release_i),
      .wr_valid_i         (ringa_wr_valid),
      .wr_ready_o         (ringa_wr_ready),
      .wr_i               (ringa_wr),
      .idle_o             (ringa_idle),
      .rd_valid_i         (ringa_rd_valid_i),
      .rd_x_i             (ringa_rd_i.x),
      .rd_y_i             (ringa_rd_i.y),
      .rd_chroma_i        (1'b0),
      .rd_cr_i            (1'b0),
      .data_valid_o       (ringa_data_valid_o),
      .data_o             (ringa_data_o)
  );

  alr_fetch_ring #(
      .Slots(RingBSlots),
      .RingB(1'b1)
  ) u_ring_b (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .clear_i            (clear_i),
      .alloc_valid_i      (alloc_valid),
      .alloc_base_i       (alloc_base_b),
      .alloc_phase_i      (alloc_phase),
      .alloc_count_i      (alloc_count),
      .alloc_reuse_i      (alloc_reuse),
      .alloc_move_i       (alloc_move),
      .alloc_chroma_move_i(alloc_chroma_move),
      .wr_ptr_o           (ringb_wr_ptr),
      .free_o             (ringb_free),
      .newest_valid_o     (ringb_newest_valid),
      .newest_base_o      (ringb_newest_base),
      .windows_o          (ringb_windows),
      .release_i          (ringb_release_i),
      .wr_valid_i         (ringb_wr_valid),
      .wr_ready_o         (ringb_wr_ready),
      .wr_i               (ringb_wr),
      .idle_o             (ringb_idle),
      .rd_valid_i         (ringb_rd_valid_i),
      .rd_x_i             (ringb_rd_i.x),
      .rd_y_i             (ringb_rd_i.y),
      .rd_chroma_i        (ringb_rd_i.comp != CompY),
      .rd_cr_i            (ringb_rd_i.comp == CompCr),
      .data_valid_o       (ringb_data_valid_o),
      .data_o             (ringb_data_o)
  );

  // Source CTU banks
  alr_fetch_src u_src (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clear_i             (clear_i),
      .width_i             (cfg_i.width),
      .height_i            (cfg_i.height),
      .slot_start_i        (slot_start_i),
      .token_s1_i          (tokens_i[1]),
      .wr_valid_i          (src_wr_valid),
      .wr_bank_i           (src_wr_bank),
      .wr_addr_i           (src_wr_addr),
      .wr_data_i           (src_wr_data),
      .above_valid_i       (above_valid),
      .above_bank_i        (above_bank),
      .above_group_i       (above_group),
      .above_data_i        (above_data),
      .src_s1_valid_o      (src_s1_valid_o),
      .src_s1_o            (src_s1_o),
      .src_md_rd_valid_i   (src_md_rd_valid_i),
      .src_md_rd_i         (src_md_rd_i),
      .src_md_data_valid_o (src_md_data_valid_o),
      .src_md_data_o       (src_md_data_o),
      .src_fme_rd_valid_i  (src_fme_rd_valid_i),
      .src_fme_rd_i        (src_fme_rd_i),
      .src_fme_data_valid_o(src_fme_data_valid_o),
      .src_fme_data_o      (src_fme_data_o),
      .src_lf_rd_valid_i   (src_lf_rd_valid_i),
      .src_lf_rd_i         (src_lf_rd_i),
      .src_lf_data_valid_o (src_lf_data_valid_o),
      .src_lf_data_o       (src_lf_data_o)
  );

  // Where the cycles of each CTU go, printed with +fetch_cycles
`ifndef SYNTHESIS
  logic      [15:0] cycles_q;
  logic      [15:0] alloc_cycles_q;
  logic      [15:0] issue_end_q;
  logic      [15:0] wait_ringa_q;
  logic      [15:0] wait_ringb_q;
  logic      [15:0] wait_cr_q;
  logic      [15:0] wait_beat_q;
  logic      [15:0] wait_job_q;
  logic      [15:0] wait_port_q;
  logic      [15:0] window_beats_q;
  logic      [15:0] other_beats_q;
  logic      [15:0] ringb_reads_q;
  logic      [15:0] ringa_reads_q;
  logic      [ 5:0] new_groups_q;
  logic             reused_q;
  row_move_t        moved_q;
  logic             busy_q;
  logic             window_beat;

  assign window_beat = (job_head.dest == DestRingLuma) || (job_head.dest == DestRingChroma);

  always_ff @(posedge clk_i) begin
    if (!rst_n || clear_i || done_o) begin
      busy_q <= 1'b0;
    end else if (slot_start_i && tokens_i[0].valid) begin
      busy_q         <= 1'b1;
      cycles_q       <= '0;
      alloc_cycles_q <= '0;
      issue_end_q    <= '0;
      wait_ringa_q   <= '0;
      wait_ringb_q   <= '0;
      wait_cr_q      <= '0;
      wait_beat_q    <= '0;
      wait_job_q     <= '0;
      wait_port_q    <= '0;
      window_beats_q <= '0;
      other_beats_q  <= '0;
      ringb_reads_q  <= '0;
      ringa_reads_q  <= '0;
    end else if (busy_q) begin
      cycles_q <= cycles_q + 1'b1;
      if (alloc_valid) begin
        alloc_cycles_q <= cycles_q;
        new_groups_q   <= alloc_count;
        reused_q       <= alloc_reuse;
        moved_q        <= alloc_move;
      end
      if (u_seq.phase_q == u_seq.PhEnd && issue_end_q == '0) begin
        issue_end_q <= cycles_q;
      end
      if (u_dispatch.valid_q && !unit_ready) begin
        if (u_dispatch.cr_pending_q) begin
          wait_cr_q <= wait_cr_q + 1'b1;
        end else if (u_dispatch.to_ring_b && !ringb_wr_ready) begin
          wait_ringb_q <= wait_ringb_q + 1'b1;
        end else begin
          wait_ringa_q <= wait_ringa_q + 1'b1;
        end
      end else if (!unit_valid && job_pop_valid) begin
        wait_beat_q <= wait_beat_q + 1'b1;
      end else if (!job_pop_valid && (u_seq.state_q != u_seq.SWait)) begin
        wait_job_q <= wait_job_q + 1'b1;
      end
      if (rd_req_valid && !rd_req_ready) begin
        wait_port_q <= wait_port_q + 1'b1;
      end
      if (beat_valid && beat_ready) begin
        if (window_beat) begin
          window_beats_q <= window_beats_q + 1'b1;
        end else begin
          other_beats_q <= other_beats_q + 1'b1;
        end
      end
      ringb_reads_q <= ringb_reads_q + 16'(ringb_rd_valid_i);
      ringa_reads_q <= ringa_reads_q + 16'(ringa_rd_valid_i);
    end
    if (done_o && busy_q && $test$plusargs("fetch_cycles")) begin
      $write("fetch_cycles ctu %0d cycles %0d alloc %0d issued %0d groups %0d reuse %0d move %0d",
             u_seq.token_q.ctu_idx, cycles_q, alloc_cycles_q, issue_end_q, new_groups_q, reused_q,
             moved_q);
      $write(" window_beats %0d other_beats %0d wait_ringb %0d wait_ringa %0d wait_cr %0d",
             window_beats_q, other_beats_q, wait_ringb_q, wait_ringa_q, wait_cr_q);
      $display(" wait_beat %0d wait_job %0d wait_port %0d ringb_reads %0d ringa_reads %0d",
               wait_beat_q, wait_job_q, wait_port_q, ringb_reads_q, ringa_reads_q);
    end
  end
`endif

  `ALR_ASSERT_KNOWN(done_known, done_o)
  `ALR_ASSERT(
      ring_a_read_in_window,
      ringa_rd_valid_i |-> (ringa_rd_i.x < WinCoordW'(WinWidth)) && (ringa_rd_i.y < WinCoordW'(WinHeight)))

endmodule
