`timescale 1ps / 1ps

// Netlist of alr_venc from unknown state through reset: every handshake and interrupt output
// must be known from the second cycle after rst_ni is released, with idle inputs.
module tb_reset;
  import alr_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;

  // Outputs of the register port, the memory port and the stream
  logic                 axil_awready;
  logic                 axil_wready;
  logic [          1:0] axil_bresp;
  logic                 axil_bvalid;
  logic                 axil_arready;
  logic [AxilDataW-1:0] axil_rdata;
  logic [          1:0] axil_rresp;
  logic                 axil_rvalid;
  logic [   AxiIdW-1:0] axi_awid;
  logic [ AxiAddrW-1:0] axi_awaddr;
  logic [  AxiLenW-1:0] axi_awlen;
  logic [          2:0] axi_awsize;
  logic [          1:0] axi_awburst;
  logic [          3:0] axi_awcache;
  logic [          2:0] axi_awprot;
  logic                 axi_awvalid;
  logic [ AxiDataW-1:0] axi_wdata;
  logic [ AxiStrbW-1:0] axi_wstrb;
  logic                 axi_wlast;
  logic                 axi_wvalid;
  logic                 axi_bready;
  logic [   AxiIdW-1:0] axi_arid;
  logic [ AxiAddrW-1:0] axi_araddr;
  logic [  AxiLenW-1:0] axi_arlen;
  logic [          2:0] axi_arsize;
  logic [          1:0] axi_arburst;
  logic [          3:0] axi_arcache;
  logic [          2:0] axi_arprot;
  logic                 axi_arvalid;
  logic                 axi_rready;
  logic [AxisDataW-1:0] axis_tdata;
  logic [AxisKeepW-1:0] axis_tkeep;
  logic                 axis_tlast;
  logic                 axis_tuser;
  logic                 axis_tvalid;
  logic                 irq;

  always #1250 clk = ~clk;

  // Inputs held idle: no request, every ready asserted
  alr_venc u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  ('0),
      .s_axil_awprot_i  ('0),
      .s_axil_awvalid_i (1'b0),
      .s_axil_awready_o (axil_awready),
      .s_axil_wdata_i   ('0),
      .s_axil_wstrb_i   ('0),
      .s_axil_wvalid_i  (1'b0),
      .s_axil_wready_o  (axil_wready),
      .s_axil_bresp_o   (axil_bresp),
      .s_axil_bvalid_o  (axil_bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_araddr_i  ('0),
      .s_axil_arprot_i  ('0),
      .s_axil_arvalid_i (1'b0),
      .s_axil_arready_o (axil_arready),
      .s_axil_rdata_o   (axil_rdata),
      .s_axil_rresp_o   (axil_rresp),
      .s_axil_rvalid_o  (axil_rvalid),
      .s_axil_rready_i  (1'b1),
      .m_axi_awid_o     (axi_awid),
      .m_axi_awaddr_o   (axi_awaddr),
      .m_axi_awlen_o    (axi_awlen),
      .m_axi_awsize_o   (axi_awsize),
      .m_axi_awburst_o  (axi_awburst),
      .m_axi_awcache_o  (axi_awcache),
      .m_axi_awprot_o   (axi_awprot),
      .m_axi_awvalid_o  (axi_awvalid),
      .m_axi_awready_i  (1'b1),
      .m_axi_wdata_o    (axi_wdata),
      .m_axi_wstrb_o    (axi_wstrb),
      .m_axi_wlast_o    (axi_wlast),
      .m_axi_wvalid_o   (axi_wvalid),
      .m_axi_wready_i   (1'b1),
      .m_axi_bid_i      ('0),
      .m_axi_bresp_i    ('0),
      .m_axi_bvalid_i   (1'b0),
      .m_axi_bready_o   (axi_bready),
      .m_axi_arid_o     (axi_arid),
      .m_axi_araddr_o   (axi_araddr),
      .m_axi_arlen_o    (axi_arlen),
      .m_axi_arsize_o   (axi_arsize),
      .m_axi_arburst_o  (axi_arburst),
      .m_axi_arcache_o  (axi_arcache),
      .m_axi_arprot_o   (axi_arprot),
      .m_axi_arvalid_o  (axi_arvalid),
      .m_axi_arready_i  (1'b1),
      .m_axi_rid_i      ('0),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    ('0),
      .m_axi_rlast_i    (1'b0),
      .m_axi_rvalid_i   (1'b0),
      .m_axi_rready_o   (axi_rready),
      .m_axis_tdata_o   (axis_tdata),
      .m_axis_tkeep_o   (axis_tkeep),
      .m_axis_tlast_o   (axis_tlast),
      .m_axis_tuser_o   (axis_tuser),
      .m_axis_tvalid_o  (axis_tvalid),
      .m_axis_tready_i  (1'b1),
      .src_frame_start_i(1'b0),
      .src_row_ready_i  (1'b0),
      .irq_o            (irq)
  );

  // Handshake and interrupt outputs, by name for the messages
  logic [11:0] control;
  assign control = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    axis_tvalid,
    irq
  };
  localparam string Names[12] = '{
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "m_axis_tvalid_o",
      "irq_o"
  };

  int errors = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The reset synchronizer releases the units two edges later
    repeat (2) @(posedge clk);
    repeat (CheckCycles) begin
      @(negedge clk);
      for (int i = 0; i < $bits(control); i++) begin
        if ($isunknown(control[$bits(control)-1-i])) begin
          if (errors < 20) $error("%s is unknown at %0t", Names[i], $time);
          errors++;
        end
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown control output samples", errors);
    $finish;
  end
endmodule
