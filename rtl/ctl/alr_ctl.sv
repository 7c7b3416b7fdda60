// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_ctl (
    input  logic                      clk_i,
    input  logic                      rst_ni,

    // Register slave
    input  logic [alr_pkg::AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [2:0]                s_axil_awprot_i,
    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [alr_pkg::AxilDataW-1:0] s_axil_wdata_i,
    input  logic [3:0]                s_axil_wstrb_i,
    input  logic                      s_axil_wvalid_i,
    output logic                      s_axil_wready_o,
    output logic [1:0]                s_axil_bresp_o,
    output logic                      s_axil_bvalid_o,
    input  logic                      s_axil_bready_i,
    input  logic [alr_pkg::AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [2:0]                s_axil_arprot_i,
    input  logic                      s_axil_arvalid_i,
    output logic                      s_axil_arready_o,
    output logic [alr_pkg::AxilDataW-1:0] s_axil_rdata_o,
    output logic [1:0]                s_axil_rresp_o,
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,

    // Source pacing and interrupt
    input  logic                      src_frame_start_i,
    input  logic                      src_row_ready_i,
    output logic                      irq_o,

    // Pipeline control
    output logic                      clear_o,
    output alr_pkg::frame_cfg_t       cfg_o,
    output logic                      frame_start_o,
    output logic                      slot_start_o,
    output alr_pkg::token_vec_t       tokens_o,
    input  logic                      fetch_done_i,
    input  logic                      ime_done_i,
    input  logic                      intra_done_i,
    input  logic                      rc_done_i,
    input  logic                      md_done_i,
    input  logic                      lf_done_i,
    input  logic                      cabac_done_i,

    // Memory and output status
    input  logic                      wr_idle_i,
    input  logic                      rd_err_i,
    input  logic                      wr_err_i,
    input  logic                      out_idle_i,
    input  logic                      row_done_i,
    input  logic                      ctu_bits_valid_i,
    input  alr_pkg::ctu_bits_t        ctu_bits_i,
    output logic [31:0]               ring_rdptr_o,
    input  logic [31:0]               ring_wrptr_i
);

  assign s_axil_awready_o = '0;
  assign s_axil_wready_o = '0;
  assign s_axil_bresp_o = '0;
  assign s_axil_bvalid_o = '0;
  assign s_axil_arready_o = '0;
  assign s_axil_rdata_o = '0;
  assign s_axil_rresp_o = '0;
  assign s_axil_rvalid_o = '0;
  assign irq_o = '0;
  assign clear_o = '0;
  assign cfg_o = '0;
  assign frame_start_o = '0;
  assign slot_start_o = '0;
  assign tokens_o = '0;
  assign ring_rdptr_o = '0;

endmodule
