// Alrescha-VENC top level. Eleven units form a five-stage CTU pipeline that
// alr_ctl advances one slot at a time: S0 alr_fetch, S1 alr_ime, alr_intra and
// alr_rc, S2 alr_md with alr_mrg, alr_fme, alr_tq and the intra prediction
// engine, S3 alr_lf and S4 alr_cabac. alr_fetch owns the AXI4 master port.
`include "alr_assert.svh"

module alr_venc
  import alr_pkg::*;
(
    input  logic                 clk_i,
    // Every unit synchronizes its own release, and the top's assertions take rst_ni as it is
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register slave
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [2:0]           s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [3:0]           s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [1:0]           s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [2:0]           s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [1:0]           s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // Memory master
    output logic [AxiIdW-1:0]    m_axi_awid_o,
    output logic [AxiAddrW-1:0]  m_axi_awaddr_o,
    output logic [AxiLenW-1:0]   m_axi_awlen_o,
    output logic [2:0]           m_axi_awsize_o,
    output logic [1:0]           m_axi_awburst_o,
    output logic [3:0]           m_axi_awcache_o,
    output logic [2:0]           m_axi_awprot_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [AxiDataW-1:0]  m_axi_wdata_o,
    output logic [AxiStrbW-1:0]  m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    input  logic [AxiIdW-1:0]    m_axi_bid_i,
    input  logic [1:0]           m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    output logic [AxiIdW-1:0]    m_axi_arid_o,
    output logic [AxiAddrW-1:0]  m_axi_araddr_o,
    output logic [AxiLenW-1:0]   m_axi_arlen_o,
    output logic [2:0]           m_axi_arsize_o,
    output logic [1:0]           m_axi_arburst_o,
    output logic [3:0]           m_axi_arcache_o,
    output logic [2:0]           m_axi_arprot_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    input  logic [AxiIdW-1:0]    m_axi_rid_i,
    input  logic [AxiDataW-1:0]  m_axi_rdata_i,
    input  logic [1:0]           m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,

    // Elementary stream
    output logic [AxisDataW-1:0] m_axis_tdata_o,
    output logic [AxisKeepW-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic                 m_axis_tuser_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,

    // Source pacing and interrupt
    input  logic                 src_frame_start_i,
    input  logic                 src_row_ready_i,
    output logic                 irq_o
);

  // Pipeline control
  logic       clear;
  frame_cfg_t cfg;
  logic       frame_start;
  logic       slot_start;
  token_vec_t tokens;
  logic       fetch_done;
  logic       ime_done;
  logic       intra_done;
  logic       rc_done;
  logic       md_done;
  logic       lf_done;
  logic       cabac_done;

  // Status
  logic        wr_idle;
  logic        rd_err;
  logic        wr_err;
  logic        out_idle;
  logic        row_done;
  logic        ring_err;
  logic        ctu_bits_valid;
  ctu_bits_t   ctu_bits;
  logic [31:0] ring_rdptr;
  logic [31:0] ring_wrptr;

  // Source CTU
  logic      src_s1_valid;
  src_row_t  src_s1;
  logic      src_md_rd_valid;
  src_rd_t   src_md_rd;
  logic      src_md_data_valid;
  pix_row_t  src_md_data;
  logic      src_fme_rd_valid;
  src_rd_t   src_fme_rd;
  logic      src_fme_data_valid;
  pix_row_t  src_fme_data;
  logic      src_lf_rd_valid;
  src_rd_t   src_lf_rd;
  logic      src_lf_data_valid;
  pix_row_t  src_lf_data;

  // Search rings
  logic       ringa_rd_valid;
  ringa_rd_t  ringa_rd;
  logic       ringa_data_valid;
  ringa_seg_t ringa_data;
  logic       ringa_release;
  logic       ringb_rd_valid;
  ringb_rd_t  ringb_rd;
  logic       ringb_data_valid;
  ringb_seg_t ringb_data;
  logic       ringb_release;

  // Search results
  ctu_info_t  info_s1;
  ctu_info_t  info_s2;
  logic       ime_res_valid;
  ime_res_t   ime_res;
  logic       intra_res_valid;
  intra_res_t intra_res;
  logic       rc_res_valid;
  logic       rc_qg_valid;
  rc_res_t    rc_res;

  // S2 engines
  logic       fme_cmd_valid;
  logic       fme_cmd_ready;
  fme_cmd_t   fme_cmd;
  logic       fme_pred_valid;
  pred_beat_t fme_pred;
  logic       fme_pred_last;
  logic       fme_stat_valid;
  fme_stat_t  fme_stat;
  logic        fme_refine_valid;
  fme_refine_t fme_refine;
  logic       ipred_cmd_valid;
  logic       ipred_cmd_ready;
  ipred_cmd_t ipred_cmd;
  logic       ipred_beat_valid;
  pred_beat_t ipred_beat;
  logic       ipred_beat_last;
  logic        tqf_cmd_valid;
  logic        tqf_cmd_ready;
  tq_cmd_t     tqf_cmd;
  logic        tqf_in_valid;
  logic        tqf_in_ready;
  resid_beat_t tqf_in;
  logic        tqf_in_last;
  logic        tqf_out_valid;
  coef_beat_t  tqf_out;
  logic        tqf_out_last;
  logic        tqf_stat_valid;
  tq_stat_t    tqf_stat;
  logic        tqi_cmd_valid;
  logic        tqi_cmd_ready;
  tq_cmd_t     tqi_cmd;
  logic        tqi_in_valid;
  logic        tqi_in_ready;
  coef_beat_t  tqi_in;
  logic        tqi_in_last;
  logic        tqi_out_valid;
  coef_beat_t  tqi_out;
  logic        tqi_out_last;
  logic        tqi_release_valid;
  logic        tqi_release_ready;

  // S2 to S3 and S4
  logic                     syn_rd_valid;
  logic [1:0]               syn_rd_bank;
  logic [3:0]               syn_rd_idx;
  cu_syn_t                  syn_rd_cu;
  ctu_syn_t [SynBanks-1:0]  ctu_syn;
  logic                     coef_rd_valid;
  coef_rd_t                 coef_rd;
  coef_sb_t                 coef_rd_data;
  logic                     rec_rd_valid;
  rec_rd_t                  rec_rd;
  pix_row_t                 rec_rd_data;
  dbk_edge_t [RecBanks-1:0] dbk_edge;
  logic                     ctu_forced_valid;
  logic                     ctu_forced;
  sao_param_t [SaoBanks-1:0] sao_param;

  // Memory write clients
  logic         lf_wr_req_valid;
  logic         lf_wr_req_ready;
  mem_wr_req_t  lf_wr_req;
  logic         lf_wr_beat_valid;
  logic         lf_wr_beat_ready;
  mem_wr_beat_t lf_wr_beat;
  logic         lf_wr_resp_valid;
  logic         lf_wr_resp_err;
  logic         md_wr_req_valid;
  logic         md_wr_req_ready;
  mem_wr_req_t  md_wr_req;
  logic         md_wr_beat_valid;
  logic         md_wr_beat_ready;
  mem_wr_beat_t md_wr_beat;
  logic         md_wr_resp_valid;
  logic         md_wr_resp_err;
  logic         cabac_wr_req_valid;
  logic         cabac_wr_req_ready;
  mem_wr_req_t  cabac_wr_req;
  logic         cabac_wr_beat_valid;
  logic         cabac_wr_beat_ready;
  mem_wr_beat_t cabac_wr_beat;
  logic         cabac_wr_resp_valid;
  logic         cabac_wr_resp_err;

  // Registers, credits and the slot scheduler
  alr_ctl u_ctl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awprot_i   (s_axil_awprot_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arprot_i   (s_axil_arprot_i),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .src_frame_start_i (src_frame_start_i),
      .src_row_ready_i   (src_row_ready_i),
      .irq_o             (irq_o),
      .clear_o           (clear),
      .cfg_o             (cfg),
      .frame_start_o     (frame_start),
      .slot_start_o      (slot_start),
      .tokens_o          (tokens),
      .fetch_done_i      (fetch_done),
      .ime_done_i        (ime_done),
      .intra_done_i      (intra_done),
      .rc_done_i         (rc_done),
      .md_done_i         (md_done),
      .lf_done_i         (lf_done),
      .cabac_done_i      (cabac_done),
      .wr_idle_i         (wr_idle),
      .rd_err_i          (rd_err),
      .wr_err_i          (wr_err),
      .ring_err_i        (ring_err),
      .out_idle_i        (out_idle),
      .row_done_i        (row_done),
      .ctu_bits_valid_i  (ctu_bits_valid),
      .ctu_bits_i        (ctu_bits),
      .ring_rdptr_o      (ring_rdptr),
      .ring_wrptr_i      (ring_wrptr)
  );

  // S0: memory port, source CTU and search rings
  alr_fetch u_fetch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear),
      .cfg_i                 (cfg),
      .frame_start_i         (frame_start),
      .slot_start_i          (slot_start),
      .tokens_i              (tokens),
      .done_o                (fetch_done),
      .m_axi_awid_o          (m_axi_awid_o),
      .m_axi_awaddr_o        (m_axi_awaddr_o),
      .m_axi_awlen_o         (m_axi_awlen_o),
      .m_axi_awsize_o        (m_axi_awsize_o),
      .m_axi_awburst_o       (m_axi_awburst_o),
      .m_axi_awcache_o       (m_axi_awcache_o),
      .m_axi_awprot_o        (m_axi_awprot_o),
      .m_axi_awvalid_o       (m_axi_awvalid_o),
      .m_axi_awready_i       (m_axi_awready_i),
      .m_axi_wdata_o         (m_axi_wdata_o),
      .m_axi_wstrb_o         (m_axi_wstrb_o),
      .m_axi_wlast_o         (m_axi_wlast_o),
      .m_axi_wvalid_o        (m_axi_wvalid_o),
      .m_axi_wready_i        (m_axi_wready_i),
      .m_axi_bid_i           (m_axi_bid_i),
      .m_axi_bresp_i         (m_axi_bresp_i),
      .m_axi_bvalid_i        (m_axi_bvalid_i),
      .m_axi_bready_o        (m_axi_bready_o),
      .m_axi_arid_o          (m_axi_arid_o),
      .m_axi_araddr_o        (m_axi_araddr_o),
      .m_axi_arlen_o         (m_axi_arlen_o),
      .m_axi_arsize_o        (m_axi_arsize_o),
      .m_axi_arburst_o       (m_axi_arburst_o),
      .m_axi_arcache_o       (m_axi_arcache_o),
      .m_axi_arprot_o        (m_axi_arprot_o),
      .m_axi_arvalid_o       (m_axi_arvalid_o),
      .m_axi_arready_i       (m_axi_arready_i),
      .m_axi_rid_i           (m_axi_rid_i),
      .m_axi_rdata_i         (m_axi_rdata_i),
      .m_axi_rresp_i         (m_axi_rresp_i),
      .m_axi_rlast_i         (m_axi_rlast_i),
      .m_axi_rvalid_i        (m_axi_rvalid_i),
      .m_axi_rready_o        (m_axi_rready_o),
      .src_s1_valid_o        (src_s1_valid),
      .src_s1_o              (src_s1),
      .src_md_rd_valid_i     (src_md_rd_valid),
      .src_md_rd_i           (src_md_rd),
      .src_md_data_valid_o   (src_md_data_valid),
      .src_md_data_o         (src_md_data),
      .src_fme_rd_valid_i    (src_fme_rd_valid),
      .src_fme_rd_i          (src_fme_rd),
      .src_fme_data_valid_o  (src_fme_data_valid),
      .src_fme_data_o        (src_fme_data),
      .src_lf_rd_valid_i     (src_lf_rd_valid),
      .src_lf_rd_i           (src_lf_rd),
      .src_lf_data_valid_o   (src_lf_data_valid),
      .src_lf_data_o         (src_lf_data),
      .ringa_rd_valid_i      (ringa_rd_valid),
      .ringa_rd_i            (ringa_rd),
      .ringa_data_valid_o    (ringa_data_valid),
      .ringa_data_o          (ringa_data),
      .ringa_release_i       (ringa_release),
      .ringb_rd_valid_i      (ringb_rd_valid),
      .ringb_rd_i            (ringb_rd),
      .ringb_data_valid_o    (ringb_data_valid),
      .ringb_data_o          (ringb_data),
      .ringb_release_i       (ringb_release),
      .info_s1_o             (info_s1),
      .info_s2_o             (info_s2),
      .ime_res_valid_i       (ime_res_valid),
      .ime_ctu_mv_i          (ime_res.ctu_mv),
      .lf_wr_req_valid_i     (lf_wr_req_valid),
      .lf_wr_req_ready_o     (lf_wr_req_ready),
      .lf_wr_req_i           (lf_wr_req),
      .lf_wr_beat_valid_i    (lf_wr_beat_valid),
      .lf_wr_beat_ready_o    (lf_wr_beat_ready),
      .lf_wr_beat_i          (lf_wr_beat),
      .lf_wr_resp_valid_o    (lf_wr_resp_valid),
      .lf_wr_resp_err_o      (lf_wr_resp_err),
      .md_wr_req_valid_i     (md_wr_req_valid),
      .md_wr_req_ready_o     (md_wr_req_ready),
      .md_wr_req_i           (md_wr_req),
      .md_wr_beat_valid_i    (md_wr_beat_valid),
      .md_wr_beat_ready_o    (md_wr_beat_ready),
      .md_wr_beat_i          (md_wr_beat),
      .md_wr_resp_valid_o    (md_wr_resp_valid),
      .md_wr_resp_err_o      (md_wr_resp_err),
      .cabac_wr_req_valid_i  (cabac_wr_req_valid),
      .cabac_wr_req_ready_o  (cabac_wr_req_ready),
      .cabac_wr_req_i        (cabac_wr_req),
      .cabac_wr_beat_valid_i (cabac_wr_beat_valid),
      .cabac_wr_beat_ready_o (cabac_wr_beat_ready),
      .cabac_wr_beat_i       (cabac_wr_beat),
      .cabac_wr_resp_valid_o (cabac_wr_resp_valid),
      .cabac_wr_resp_err_o   (cabac_wr_resp_err),
      .wr_idle_o             (wr_idle),
      .rd_err_o              (rd_err),
      .wr_err_o              (wr_err)
  );

  // S1: integer search
  alr_ime u_ime (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .cfg_i              (cfg),
      .slot_start_i       (slot_start),
      .tokens_i           (tokens),
      .done_o             (ime_done),
      .src_s1_valid_i     (src_s1_valid),
      .src_s1_i           (src_s1),
      .info_s1_i          (info_s1),
      .rc_valid_i         (rc_res_valid),
      .rc_i               (rc_res),
      .ringa_rd_valid_o   (ringa_rd_valid),
      .ringa_rd_o         (ringa_rd),
      .ringa_data_valid_i (ringa_data_valid),
      .ringa_data_i       (ringa_data),
      .ringa_release_o    (ringa_release),
      .res_valid_o        (ime_res_valid),
      .res_o              (ime_res)
  );

  // S1: rough intra search; S2: intra prediction engine
  alr_intra u_intra (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .cfg_i              (cfg),
      .slot_start_i       (slot_start),
      .tokens_i           (tokens),
      .done_o             (intra_done),
      .src_s1_valid_i     (src_s1_valid),
      .src_s1_i           (src_s1),
      .info_s1_i          (info_s1),
      .rc_valid_i         (rc_res_valid),
      .rc_i               (rc_res),
      .res_valid_o        (intra_res_valid),
      .res_o              (intra_res),
      .ipred_cmd_valid_i  (ipred_cmd_valid),
      .ipred_cmd_ready_o  (ipred_cmd_ready),
      .ipred_cmd_i        (ipred_cmd),
      .ipred_beat_valid_o (ipred_beat_valid),
      .ipred_beat_o       (ipred_beat),
      .ipred_beat_last_o  (ipred_beat_last)
  );

  // S1: quantizer targets and lambdas
  alr_rc u_rc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .cfg_i             (cfg),
      .slot_start_i      (slot_start),
      .tokens_i          (tokens),
      .done_o            (rc_done),
      .info_s1_i         (info_s1),
      .src_s1_valid_i    (src_s1_valid),
      .src_s1_i          (src_s1),
      .ctu_bits_valid_i  (ctu_bits_valid),
      .ctu_bits_i        (ctu_bits),
      .ctu_forced_valid_i(ctu_forced_valid),
      .ctu_forced_i      (ctu_forced),
      .res_valid_o       (rc_res_valid),
      .qg_valid_o        (rc_qg_valid),
      .res_o             (rc_res)
  );

  // S2: interpolation and SATD engine
  alr_fme u_fme (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .cfg_i              (cfg),
      .info_s2_i          (info_s2),
      .token_i            (tokens[2]),
      .cmd_valid_i        (fme_cmd_valid),
      .cmd_ready_o        (fme_cmd_ready),
      .cmd_i              (fme_cmd),
      .pred_valid_o       (fme_pred_valid),
      .pred_o             (fme_pred),
      .pred_last_o        (fme_pred_last),
      .refine_valid_o     (fme_refine_valid),
      .refine_o           (fme_refine),
      .stat_valid_o       (fme_stat_valid),
      .stat_o             (fme_stat),
      .ringb_rd_valid_o   (ringb_rd_valid),
      .ringb_rd_o         (ringb_rd),
      .ringb_data_valid_i (ringb_data_valid),
      .ringb_data_i       (ringb_data),
      .src_rd_valid_o     (src_fme_rd_valid),
      .src_rd_o           (src_fme_rd),
      .src_data_valid_i   (src_fme_data_valid),
      .src_data_i         (src_fme_data)
  );

  // S2: merge and AMVP lists
  logic                   mrg_req_valid;
  alr_mrg_pkg::mrg_req_t  mrg_req;
  logic                   mrg_res_valid;
  alr_mrg_pkg::mrg_res_t  mrg_res;
  logic                   mrg_skip_start;
  alr_mrg_pkg::skip_cfg_t mrg_skip_cfg;
  logic                   mrg_skip_stat_valid;
  fme_stat_t              mrg_skip_stat;
  logic                   mrg_skip_done;
  alr_mrg_pkg::skip_res_t mrg_skip_res;

  alr_mrg u_mrg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .cfg_i            (cfg),
      .req_valid_i      (mrg_req_valid),
      .req_i            (mrg_req),
      .res_valid_o      (mrg_res_valid),
      .res_o            (mrg_res),
      .skip_start_i     (mrg_skip_start),
      .skip_cfg_i       (mrg_skip_cfg),
      .skip_stat_valid_i(mrg_skip_stat_valid),
      .skip_stat_i      (mrg_skip_stat),
      .skip_done_o      (mrg_skip_done),
      .skip_res_o       (mrg_skip_res)
  );

  // S2: transform and quantization
  alr_tq u_tq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .fwd_cmd_valid_i  (tqf_cmd_valid),
      .fwd_cmd_ready_o  (tqf_cmd_ready),
      .fwd_cmd_i        (tqf_cmd),
      .fwd_in_valid_i   (tqf_in_valid),
      .fwd_in_ready_o   (tqf_in_ready),
      .fwd_in_i         (tqf_in),
      .fwd_in_last_i    (tqf_in_last),
      .fwd_out_valid_o  (tqf_out_valid),
      .fwd_out_o        (tqf_out),
      .fwd_out_last_o   (tqf_out_last),
      .fwd_stat_valid_o (tqf_stat_valid),
      .fwd_stat_o       (tqf_stat),
      .inv_cmd_valid_i  (tqi_cmd_valid),
      .inv_cmd_ready_o  (tqi_cmd_ready),
      .inv_cmd_i        (tqi_cmd),
      .inv_in_valid_i   (tqi_in_valid),
      .inv_in_ready_o   (tqi_in_ready),
      .inv_in_i         (tqi_in),
      .inv_in_last_i    (tqi_in_last),
      .inv_release_valid_i(tqi_release_valid),
      .inv_release_ready_o(tqi_release_ready),
      .inv_out_valid_o  (tqi_out_valid),
      .inv_out_o        (tqi_out),
      .inv_out_last_o   (tqi_out_last)
  );

  // S2: mode decision and reconstruction
  alr_md u_md (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .cfg_i              (cfg),
      .slot_start_i       (slot_start),
      .tokens_i           (tokens),
      .done_o             (md_done),
      .info_s2_i          (info_s2),
      .ime_res_valid_i    (ime_res_valid),
      .ime_res_i          (ime_res),
      .intra_res_valid_i  (intra_res_valid),
      .intra_res_i        (intra_res),
      .rc_res_valid_i     (rc_qg_valid),
      .rc_res_i           (rc_res),
      .src_rd_valid_o     (src_md_rd_valid),
      .src_rd_o           (src_md_rd),
      .src_data_valid_i   (src_md_data_valid),
      .src_data_i         (src_md_data),
      .ringb_release_o    (ringb_release),
      .fme_cmd_valid_o    (fme_cmd_valid),
      .fme_cmd_ready_i    (fme_cmd_ready),
      .fme_cmd_o          (fme_cmd),
      .fme_pred_valid_i   (fme_pred_valid),
      .fme_pred_i         (fme_pred),
      .fme_pred_last_i    (fme_pred_last),
      .fme_stat_valid_i   (fme_stat_valid),
      .fme_stat_i         (fme_stat),
      .fme_refine_valid_i (fme_refine_valid),
      .fme_refine_i       (fme_refine),
      .ipred_cmd_valid_o  (ipred_cmd_valid),
      .ipred_cmd_ready_i  (ipred_cmd_ready),
      .ipred_cmd_o        (ipred_cmd),
      .ipred_beat_valid_i (ipred_beat_valid),
      .ipred_beat_i       (ipred_beat),
      .ipred_beat_last_i  (ipred_beat_last),
      .tqf_cmd_valid_o    (tqf_cmd_valid),
      .tqf_cmd_ready_i    (tqf_cmd_ready),
      .tqf_cmd_o          (tqf_cmd),
      .tqf_in_valid_o     (tqf_in_valid),
      .tqf_in_ready_i     (tqf_in_ready),
      .tqf_in_o           (tqf_in),
      .tqf_in_last_o      (tqf_in_last),
      .tqf_out_valid_i    (tqf_out_valid),
      .tqf_out_i          (tqf_out),
      .tqf_out_last_i     (tqf_out_last),
      .tqf_stat_valid_i   (tqf_stat_valid),
      .tqf_stat_i         (tqf_stat),
      .tqi_cmd_valid_o    (tqi_cmd_valid),
      .tqi_cmd_ready_i    (tqi_cmd_ready),
      .tqi_cmd_o          (tqi_cmd),
      .tqi_in_valid_o     (tqi_in_valid),
      .tqi_in_ready_i     (tqi_in_ready),
      .tqi_in_o           (tqi_in),
      .tqi_in_last_o      (tqi_in_last),
      .tqi_release_valid_o(tqi_release_valid),
      .tqi_release_ready_i(tqi_release_ready),
      .tqi_out_valid_i    (tqi_out_valid),
      .tqi_out_i          (tqi_out),
      .tqi_out_last_i     (tqi_out_last),
      .syn_rd_valid_i     (syn_rd_valid),
      .syn_rd_bank_i      (syn_rd_bank),
      .syn_rd_idx_i       (syn_rd_idx),
      .syn_rd_cu_o        (syn_rd_cu),
      .ctu_syn_o          (ctu_syn),
      .coef_rd_valid_i    (coef_rd_valid),
      .coef_rd_i          (coef_rd),
      .coef_rd_data_o     (coef_rd_data),
      .rec_rd_valid_i     (rec_rd_valid),
      .rec_rd_i           (rec_rd),
      .rec_rd_data_o      (rec_rd_data),
      .dbk_edge_o         (dbk_edge),
      .ctu_forced_valid_o (ctu_forced_valid),
      .ctu_forced_o       (ctu_forced),
      .mv_wr_req_valid_o  (md_wr_req_valid),
      .mv_wr_req_ready_i  (md_wr_req_ready),
      .mv_wr_req_o        (md_wr_req),
      .mv_wr_beat_valid_o (md_wr_beat_valid),
      .mv_wr_beat_ready_i (md_wr_beat_ready),
      .mv_wr_beat_o       (md_wr_beat),
      .mv_wr_resp_valid_i (md_wr_resp_valid),
      .mv_wr_resp_err_i   (md_wr_resp_err),
      .mrg_req_valid_o    (mrg_req_valid),
      .mrg_req_o          (mrg_req),
      .mrg_res_valid_i    (mrg_res_valid),
      .mrg_res_i          (mrg_res),
      .mrg_skip_start_o   (mrg_skip_start),
      .mrg_skip_cfg_o     (mrg_skip_cfg),
      .mrg_skip_stat_valid_o(mrg_skip_stat_valid),
      .mrg_skip_stat_o    (mrg_skip_stat),
      .mrg_skip_done_i    (mrg_skip_done),
      .mrg_skip_res_i     (mrg_skip_res)
  );

  // S3: deblocking, SAO and reconstruction write-back
  alr_lf u_lf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear),
      .cfg_i               (cfg),
      .slot_start_i        (slot_start),
      .tokens_i            (tokens),
      .done_o              (lf_done),
      .rec_rd_valid_o      (rec_rd_valid),
      .rec_rd_o            (rec_rd),
      .rec_rd_data_i       (rec_rd_data),
      .dbk_edge_i          (dbk_edge),
      .src_rd_valid_o      (src_lf_rd_valid),
      .src_rd_o            (src_lf_rd),
      .src_data_valid_i    (src_lf_data_valid),
      .src_data_i          (src_lf_data),
      .sao_param_o         (sao_param),
      .rec_wr_req_valid_o  (lf_wr_req_valid),
      .rec_wr_req_ready_i  (lf_wr_req_ready),
      .rec_wr_req_o        (lf_wr_req),
      .rec_wr_beat_valid_o (lf_wr_beat_valid),
      .rec_wr_beat_ready_i (lf_wr_beat_ready),
      .rec_wr_beat_o       (lf_wr_beat),
      .rec_wr_resp_valid_i (lf_wr_resp_valid),
      .rec_wr_resp_err_i   (lf_wr_resp_err)
  );

  // S4: entropy coding and output
  alr_cabac u_cabac (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear),
      .cfg_i                (cfg),
      .slot_start_i         (slot_start),
      .tokens_i             (tokens),
      .done_o               (cabac_done),
      .syn_rd_valid_o       (syn_rd_valid),
      .syn_rd_bank_o        (syn_rd_bank),
      .syn_rd_idx_o         (syn_rd_idx),
      .syn_rd_cu_i          (syn_rd_cu),
      .ctu_syn_i            (ctu_syn),
      .coef_rd_valid_o      (coef_rd_valid),
      .coef_rd_o            (coef_rd),
      .coef_rd_data_i       (coef_rd_data),
      .sao_param_i          (sao_param),
      .m_axis_tdata_o       (m_axis_tdata_o),
      .m_axis_tkeep_o       (m_axis_tkeep_o),
      .m_axis_tlast_o       (m_axis_tlast_o),
      .m_axis_tuser_o       (m_axis_tuser_o),
      .m_axis_tvalid_o      (m_axis_tvalid_o),
      .m_axis_tready_i      (m_axis_tready_i),
      .ring_wr_req_valid_o  (cabac_wr_req_valid),
      .ring_wr_req_ready_i  (cabac_wr_req_ready),
      .ring_wr_req_o        (cabac_wr_req),
      .ring_wr_beat_valid_o (cabac_wr_beat_valid),
      .ring_wr_beat_ready_i (cabac_wr_beat_ready),
      .ring_wr_beat_o       (cabac_wr_beat),
      .ring_wr_resp_valid_i (cabac_wr_resp_valid),
      .ring_wr_resp_err_i   (cabac_wr_resp_err),
      .ring_rdptr_i         (ring_rdptr),
      .ring_wrptr_o         (ring_wrptr),
      .ring_err_o           (ring_err),
      .ctu_bits_valid_o     (ctu_bits_valid),
      .ctu_bits_o           (ctu_bits),
      .row_done_o           (row_done),
      .out_idle_o           (out_idle)
  );

  `ALR_ASSERT(top_irq_known, !$isunknown(irq_o), clk_i, rst_ni)
  `ALR_ASSERT(top_axis_hold, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)

endmodule
