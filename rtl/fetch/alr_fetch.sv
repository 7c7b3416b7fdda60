// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_fetch (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i,
    input  logic                      frame_start_i,
    input  logic                      slot_start_i,
    input  alr_pkg::token_vec_t       tokens_i,
    output logic                      done_o,

    // AXI4 master
    output logic [alr_pkg::AxiIdW-1:0]   m_axi_awid_o,
    output logic [alr_pkg::AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [alr_pkg::AxiLenW-1:0]  m_axi_awlen_o,
    output logic [2:0]                m_axi_awsize_o,
    output logic [1:0]                m_axi_awburst_o,
    output logic [3:0]                m_axi_awcache_o,
    output logic [2:0]                m_axi_awprot_o,
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [alr_pkg::AxiDataW-1:0] m_axi_wdata_o,
    output logic [alr_pkg::AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    input  logic [alr_pkg::AxiIdW-1:0]   m_axi_bid_i,
    input  logic [1:0]                m_axi_bresp_i,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    output logic [alr_pkg::AxiIdW-1:0]   m_axi_arid_o,
    output logic [alr_pkg::AxiAddrW-1:0] m_axi_araddr_o,
    output logic [alr_pkg::AxiLenW-1:0]  m_axi_arlen_o,
    output logic [2:0]                m_axi_arsize_o,
    output logic [1:0]                m_axi_arburst_o,
    output logic [3:0]                m_axi_arcache_o,
    output logic [2:0]                m_axi_arprot_o,
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    input  logic [alr_pkg::AxiIdW-1:0]   m_axi_rid_i,
    input  logic [alr_pkg::AxiDataW-1:0] m_axi_rdata_i,
    input  logic [1:0]                m_axi_rresp_i,
    input  logic                      m_axi_rlast_i,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,

    // Source CTU: broadcast in S1, random access in S2 and S3
    output logic                      src_s1_valid_o,
    output alr_pkg::src_row_t         src_s1_o,
    input  logic                      src_md_rd_valid_i,
    input  alr_pkg::src_rd_t          src_md_rd_i,
    output logic                      src_md_data_valid_o,
    output alr_pkg::pix_row_t         src_md_data_o,
    input  logic                      src_fme_rd_valid_i,
    input  alr_pkg::src_rd_t          src_fme_rd_i,
    output logic                      src_fme_data_valid_o,
    output alr_pkg::pix_row_t         src_fme_data_o,
    input  logic                      src_lf_rd_valid_i,
    input  alr_pkg::src_rd_t          src_lf_rd_i,
    output logic                      src_lf_data_valid_o,
    output alr_pkg::pix_row_t         src_lf_data_o,

    // Search rings
    input  logic                      ringa_rd_valid_i,
    input  alr_pkg::ringa_rd_t        ringa_rd_i,
    output logic                      ringa_data_valid_o,
    output alr_pkg::ringa_seg_t       ringa_data_o,
    input  logic                      ringa_release_i,
    input  logic                      ringb_rd_valid_i,
    input  alr_pkg::ringb_rd_t        ringb_rd_i,
    output logic                      ringb_data_valid_o,
    output alr_pkg::ringb_seg_t       ringb_data_o,
    input  logic                      ringb_release_i,

    // CTU facts for S1 and S2, and the IME vector for the predictor
    output alr_pkg::ctu_info_t        info_s1_o,
    output alr_pkg::ctu_info_t        info_s2_o,
    input  logic                      ime_res_valid_i,
    input  alr_pkg::mv_t              ime_ctu_mv_i,

    // Write clients
    input  logic                      lf_wr_req_valid_i,
    output logic                      lf_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t      lf_wr_req_i,
    input  logic                      lf_wr_beat_valid_i,
    output logic                      lf_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t     lf_wr_beat_i,
    output logic                      lf_wr_resp_valid_o,
    output logic                      lf_wr_resp_err_o,
    input  logic                      md_wr_req_valid_i,
    output logic                      md_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t      md_wr_req_i,
    input  logic                      md_wr_beat_valid_i,
    output logic                      md_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t     md_wr_beat_i,
    output logic                      md_wr_resp_valid_o,
    output logic                      md_wr_resp_err_o,
    input  logic                      cabac_wr_req_valid_i,
    output logic                      cabac_wr_req_ready_o,
    input  alr_pkg::mem_wr_req_t      cabac_wr_req_i,
    input  logic                      cabac_wr_beat_valid_i,
    output logic                      cabac_wr_beat_ready_o,
    input  alr_pkg::mem_wr_beat_t     cabac_wr_beat_i,
    output logic                      cabac_wr_resp_valid_o,
    output logic                      cabac_wr_resp_err_o,

    // Status
    output logic                      wr_idle_o,
    output logic                      rd_err_o,
    output logic                      wr_err_o
);

  assign done_o = '0;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awvalid_o = '0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = '0;
  assign m_axi_wvalid_o = '0;
  assign m_axi_bready_o = '0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arvalid_o = '0;
  assign m_axi_rready_o = '0;
  assign src_s1_valid_o = '0;
  assign src_s1_o = '0;
  assign src_md_data_valid_o = '0;
  assign src_md_data_o = '0;
  assign src_fme_data_valid_o = '0;
  assign src_fme_data_o = '0;
  assign src_lf_data_valid_o = '0;
  assign src_lf_data_o = '0;
  assign ringa_data_valid_o = '0;
  assign ringa_data_o = '0;
  assign ringb_data_valid_o = '0;
  assign ringb_data_o = '0;
  assign info_s1_o = '0;
  assign info_s2_o = '0;
  assign lf_wr_req_ready_o = '0;
  assign lf_wr_beat_ready_o = '0;
  assign lf_wr_resp_valid_o = '0;
  assign lf_wr_resp_err_o = '0;
  assign md_wr_req_ready_o = '0;
  assign md_wr_beat_ready_o = '0;
  assign md_wr_resp_valid_o = '0;
  assign md_wr_resp_err_o = '0;
  assign cabac_wr_req_ready_o = '0;
  assign cabac_wr_beat_ready_o = '0;
  assign cabac_wr_resp_valid_o = '0;
  assign cabac_wr_resp_err_o = '0;
  assign wr_idle_o = '0;
  assign rd_err_o = '0;
  assign wr_err_o = '0;

endmodule
