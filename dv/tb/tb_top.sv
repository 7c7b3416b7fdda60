// Top-level testbench of alr_venc
`include "alr_assert.svh"

module tb_top;
  import alr_pkg::*;
  import alr_tb_pkg::*;

  localparam int unsigned CtuLines = 32;
  localparam int unsigned MaxErrorRanges = 8;
  localparam int unsigned DrainLimit = 200000;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b1;

  // Register port
  logic [AxilAddrW-1:0] axil_awaddr;
  logic [          2:0] axil_awprot;
  logic                 axil_awvalid;
  logic                 axil_awready;
  logic [AxilDataW-1:0] axil_wdata;
  logic [          3:0] axil_wstrb;
  logic                 axil_wvalid;
  logic                 axil_wready;
  logic [          1:0] axil_bresp;
  logic                 axil_bvalid;
  logic                 axil_bready;
  logic [AxilAddrW-1:0] axil_araddr;
  logic [          2:0] axil_arprot;
  logic                 axil_arvalid;
  logic                 axil_arready;
  logic [AxilDataW-1:0] axil_rdata;
  logic [          1:0] axil_rresp;
  logic                 axil_rvalid;
  logic                 axil_rready;

  // Memory port
  logic [   AxiIdW-1:0] axi_awid;
  logic [ AxiAddrW-1:0] axi_awaddr;
  logic [  AxiLenW-1:0] axi_awlen;
  logic [          2:0] axi_awsize;
  logic [          1:0] axi_awburst;
  logic [          3:0] axi_awcache;
  logic [          2:0] axi_awprot;
  logic                 axi_awvalid;
  logic                 axi_awready;
  logic [ AxiDataW-1:0] axi_wdata;
  logic [ AxiStrbW-1:0] axi_wstrb;
  logic                 axi_wlast;
  logic                 axi_wvalid;
  logic                 axi_wready;
  logic [   AxiIdW-1:0] axi_bid;
  logic [          1:0] axi_bresp;
  logic                 axi_bvalid;
  logic                 axi_bready;
  logic [   AxiIdW-1:0] axi_arid;
  logic [ AxiAddrW-1:0] axi_araddr;
  logic [  AxiLenW-1:0] axi_arlen;
  logic [          2:0] axi_arsize;
  logic [          1:0] axi_arburst;
  logic [          3:0] axi_arcache;
  logic [          2:0] axi_arprot;
  logic                 axi_arvalid;
  logic                 axi_arready;
  logic [   AxiIdW-1:0] axi_rid;
  logic [ AxiDataW-1:0] axi_rdata;
  logic [          1:0] axi_rresp;
  logic                 axi_rlast;
  logic                 axi_rvalid;
  logic                 axi_rready;

  // Stream, pacing and interrupt
  logic [AxisDataW-1:0] axis_tdata;
  logic [AxisKeepW-1:0] axis_tkeep;
  logic                 axis_tlast;
  logic                 axis_tuser;
  logic                 axis_tvalid;
  logic                 axis_tready;
  logic                 src_frame_start;
  logic                 src_row_ready;
  logic                 irq;
  logic                 trace_flush = 1'b0;

  // Two time units a cycle; results are counted in cycles. The clock starts after the falling
  // edge of rst_ni at time 1 (see the main sequence).
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  alr_venc u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (axil_awaddr),
      .s_axil_awprot_i  (axil_awprot),
      .s_axil_awvalid_i (axil_awvalid),
      .s_axil_awready_o (axil_awready),
      .s_axil_wdata_i   (axil_wdata),
      .s_axil_wstrb_i   (axil_wstrb),
      .s_axil_wvalid_i  (axil_wvalid),
      .s_axil_wready_o  (axil_wready),
      .s_axil_bresp_o   (axil_bresp),
      .s_axil_bvalid_o  (axil_bvalid),
      .s_axil_bready_i  (axil_bready),
      .s_axil_araddr_i  (axil_araddr),
      .s_axil_arprot_i  (axil_arprot),
      .s_axil_arvalid_i (axil_arvalid),
      .s_axil_arready_o (axil_arready),
      .s_axil_rdata_o   (axil_rdata),
      .s_axil_rresp_o   (axil_rresp),
      .s_axil_rvalid_o  (axil_rvalid),
      .s_axil_rready_i  (axil_rready),
      .m_axi_awid_o     (axi_awid),
      .m_axi_awaddr_o   (axi_awaddr),
      .m_axi_awlen_o    (axi_awlen),
      .m_axi_awsize_o   (axi_awsize),
      .m_axi_awburst_o  (axi_awburst),
      .m_axi_awcache_o  (axi_awcache),
      .m_axi_awprot_o   (axi_awprot),
      .m_axi_awvalid_o  (axi_awvalid),
      .m_axi_awready_i  (axi_awready),
      .m_axi_wdata_o    (axi_wdata),
      .m_axi_wstrb_o    (axi_wstrb),
      .m_axi_wlast_o    (axi_wlast),
      .m_axi_wvalid_o   (axi_wvalid),
      .m_axi_wready_i   (axi_wready),
      .m_axi_bid_i      (axi_bid),
      .m_axi_bresp_i    (axi_bresp),
      .m_axi_bvalid_i   (axi_bvalid),
      .m_axi_bready_o   (axi_bready),
      .m_axi_arid_o     (axi_arid),
      .m_axi_araddr_o   (axi_araddr),
      .m_axi_arlen_o    (axi_arlen),
      .m_axi_arsize_o   (axi_arsize),
      .m_axi_arburst_o  (axi_arburst),
      .m_axi_arcache_o  (axi_arcache),
      .m_axi_arprot_o   (axi_arprot),
      .m_axi_arvalid_o  (axi_arvalid),
      .m_axi_arready_i  (axi_arready),
      .m_axi_rid_i      (axi_rid),
      .m_axi_rdata_i    (axi_rdata),
      .m_axi_rresp_i    (axi_rresp),
      .m_axi_rlast_i    (axi_rlast),
      .m_axi_rvalid_i   (axi_rvalid),
      .m_axi_rready_o   (axi_rready),
      .m_axis_tdata_o   (axis_tdata),
      .m_axis_tkeep_o   (axis_tkeep),
      .m_axis_tlast_o   (axis_tlast),
      .m_axis_tuser_o   (axis_tuser),
      .m_axis_tvalid_o  (axis_tvalid),
      .m_axis_tready_i  (axis_tready),
      .src_frame_start_i(src_frame_start),
      .src_row_ready_i  (src_row_ready),
      .irq_o            (irq)
  );

  alr_tb_axil_master u_axil (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awaddr_o (axil_awaddr),
      .awprot_o (axil_awprot),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .wdata_o  (axil_wdata),
      .wstrb_o  (axil_wstrb),
      .wvalid_o (axil_wvalid),
      .wready_i (axil_wready),
      .bresp_i  (axil_bresp),
      .bvalid_i (axil_bvalid),
      .bready_o (axil_bready),
      .araddr_o (axil_araddr),
      .arprot_o (axil_arprot),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .rdata_i  (axil_rdata),
      .rresp_i  (axil_rresp),
      .rvalid_i (axil_rvalid),
      .rready_o (axil_rready),
      .irq_i    (irq)
  );

  alr_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (axi_awid),
      .awaddr_i (axi_awaddr),
      .awlen_i  (axi_awlen),
      .awsize_i (axi_awsize),
      .awburst_i(axi_awburst),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .wlast_i  (axi_wlast),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .bid_o    (axi_bid),
      .bresp_o  (axi_bresp),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .arid_i   (axi_arid),
      .araddr_i (axi_araddr),
      .arlen_i  (axi_arlen),
      .arsize_i (axi_arsize),
      .arburst_i(axi_arburst),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .rid_o    (axi_rid),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready)
  );

  alr_tb_axis_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (axis_tdata),
      .tkeep_i (axis_tkeep),
      .tlast_i (axis_tlast),
      .tuser_i (axis_tuser),
      .tvalid_i(axis_tvalid),
      .tready_o(axis_tready)
  );

  alr_tb_source u_source (
      .clk_i            (clk),
      .src_frame_start_o(src_frame_start),
      .src_row_ready_o  (src_row_ready)
  );

`ifdef ALR_GATE_LEVEL
  // The netlist keeps none of the probe's nets, so the gate-level run ties the probe off and
  // writes an empty trace
  alr_tb_trace u_trace (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .slot_start_i  (1'b0),
      .token_valid_i (1'b0),
      .syn_rd_valid_i(1'b0),
      .syn_rd_idx_i  ('0),
      .syn_rd_cu_i   ('0),
      .ctu_syn_i     ('0),
      .sao_param_i   ('0),
      .flush_i       (trace_flush)
  );
`else
  // The probe reads the syntax buffer at the nets named on the Verification page. The CTU
  // position is counted here, never taken from the token.
  alr_tb_trace u_trace (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .slot_start_i  (u_dut.slot_start),
      .token_valid_i (u_dut.tokens[4].valid),
      .syn_rd_valid_i(u_dut.syn_rd_valid),
      .syn_rd_idx_i  (u_dut.syn_rd_idx),
      .syn_rd_cu_i   (u_dut.syn_rd_cu),
      .ctu_syn_i     (u_dut.ctu_syn[u_dut.tokens[4].syn_bank]),
      .sao_param_i   (u_dut.sao_param[u_dut.tokens[4].sao_bank]),
      .flush_i       (trace_flush)
  );
`endif

  // Slot monitor: count and longest slot seen from the pulses
  longint slot_count = 0;
  longint last_slot_cycle = -1;
  longint tb_max_slot = 0;

  // A slot of length L (start cycle counted as 0) is followed by the next pulse L + 1 cycles
  // later. When the new slot holds no CTU past S0, the pipeline may have sat empty waiting for
  // a row credit, so that gap is not taken as a slot length. The gate-level run has no slot
  // pulse to watch and relies on MAX_SLOT alone.
`ifndef ALR_GATE_LEVEL
  always @(posedge clk) begin
    if (!rst_n) begin
      last_slot_cycle = -1;
      tb_max_slot = 0;
    end else if (u_dut.slot_start) begin
      if (last_slot_cycle >= 0 && (u_dut.tokens[1].valid | u_dut.tokens[2].valid |
                                   u_dut.tokens[3].valid | u_dut.tokens[4].valid) &&
          cycle - last_slot_cycle - 1 > tb_max_slot)
        tb_max_slot = cycle - last_slot_cycle - 1;
      last_slot_cycle = cycle;
      slot_count++;
    end
  end
`endif

  // Frame in flight, for the progress notes
  int                  frame_first_nal = 0;
  int                  frame_camera = 0;
  int                  frame_index = 0;
  int                  progress_nals = 0;

  // With +progress=1, one note per slice segment as it leaves, so a long run that is stopped
  // early still shows its row latencies and slots
  always @(posedge clk) begin
    if (cfg != null && cfg.progress && nals.size() > progress_nals) begin
      for (int i = progress_nals; i < nals.size(); i++) begin
        automatic int row = 0;
        automatic longint latency = -1;
        if (nals[i].cut || (nals[i].nal_type != 1 && nals[i].nal_type != 19)) continue;
        for (int k = frame_first_nal; k < i; k++)
        if (!nals[k].cut && (nals[k].nal_type == 1 || nals[k].nal_type == 19)) row++;
        if (cfg.row_pacing > 0 && row_pulse_cycle.exists(frame_camera * 64 + row))
          latency = nals[i].end_cycle - row_pulse_cycle[frame_camera*64+row];
        tb_note($sformatf(
                "progress: frame %0d row %0d out, latency %0d, %0d slots, longest slot %0d",
                frame_index,
                row,
                latency,
                slot_count,
                tb_max_slot
                ));
      end
      progress_nals = nals.size();
    end
  end

  // Run state, reported by the watchdog
  string               waiting_for = "reset";
  int                  frames_done = 0;
  int                  frames_since_reset = 0;
  int                  camera_frames = 0;
  bit                  rec_select = 0;
  bit                  after_reset = 1;
  bit                  expect_idr = 1;
  int                  expect_poc = 0;
  int                  previous_poc = -1;
  bit                  source_busy = 0;
  bit                  camera_ahead = 0;
  bit                  camera_again = 0;
  int                  rec_fd;
  int                  trace_fd;
  longint              worst_latency = -1;
  int                  worst_latency_row = -1;
  int                  latency_failures = 0;
  longint              latency_bound;
  bit                  reset_done = 0;
  bit                  reset_settled = 0;
  bit                  hard_reset = 0;
  int                  reset_frame = -1;
  int                  reset_cycles = 0;
  int                  reset_when = 0;
  int                  reads_open = 0;
  int                  writes_open = 0;
  byte unsigned        ring_bytes             [$];
  logic         [31:0] ring_rdptr = '0;
  int                  frame_errors           [int];
  int                  frame_first_byte       [int];

  // Ring as the picture in flight sees it. The frame loop holds the reader off while it moves
  // the ring between pictures, so no read pointer of the old ring is written after the restart.
  int              ring_size_active = 0;
  longint unsigned ring_base_active = region_base(RegionRing);
  bit              ring_held = 0;
  bit              ring_draining = 0;

  // Register access
  task automatic reg_write(logic [AxilAddrW-1:0] addr, logic [31:0] value);
    u_axil.write(addr, value);
  endtask

  task automatic reg_read(logic [AxilAddrW-1:0] addr, output logic [31:0] value,
                          input bit at_once = 1'b0);
    u_axil.read(addr, value, at_once);
  endtask

  // With aligned = 0, bits 3:0 of a base or stride are written nonzero. They must read back as
  // zero, and the block must use the value read back.
  function automatic logic [31:0] low_bits();
    return cfg.aligned ? 32'h0 : 32'($urandom_range(15, 1));
  endfunction

  task automatic reg_write_checked(logic [AxilAddrW-1:0] addr, logic [31:0] value);
    logic [31:0] readback;
    reg_write(addr, value | low_bits());
    if (cfg.aligned) return;
    reg_read(addr, readback);
    if (readback !== (value & ~32'hF))
      tb_error($sformatf(
               "register 0x%03h reads 0x%08h after a write of 0x%08h with bits 3:0 set",
               addr,
               readback,
               value
               ));
  endtask

  task automatic reg_write_addr(logic [AxilAddrW-1:0] low, longint unsigned addr);
    reg_write_checked(low, addr[31:0]);
    reg_write(low + 4, addr[63:32]);
  endtask

  // Reset values of the register map. Called right after a reset release, the first read is on
  // the port for the first clock edge after it.
  task automatic check_reset_values();
    logic [AxilAddrW-1:0] offsets[] = '{
        RegId,
        RegVersion,
        RegCtrl,
        RegCmd,
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegErrStatus,
        RegFrameCount,
        RegMaxSlot,
        RegPoc,
        RegPicSize,
        RegQp,
        RegCoding,
        RegRingRdPtr,
        RegRingWrPtr
    };
    logic [31:0] expected[] = '{
        IdValue,
        VersionValue,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0438_0780,
        32'h0033_0020,
        32'h0,
        32'h0,
        32'h0
    };
    logic [31:0] value;
    foreach (offsets[i]) begin
      reg_read(offsets[i], value, i == 0);
      if (value !== expected[i])
        tb_error($sformatf(
                 "register 0x%03h reads 0x%08h after reset, expected 0x%08h",
                 offsets[i],
                 value,
                 expected[i]
                 ));
    end
  endtask

  // Static configuration, written after every reset
  task automatic program_registers();
    int roi_stride = ((cfg.ctu_cols + 15) / 16) * 16;

    reg_write(RegIrqEnable, 32'h5);
    reg_write(RegPicSize, 32'(cfg.width) | (32'(cfg.height) << 16));
    reg_write(RegConfWin, 32'(cfg.conf_right) | (32'(cfg.conf_bottom) << 16));
    reg_write(RegFormat, 32'(cfg.p010));
    reg_write(RegQp,
              (32'(cfg.qp) & 32'h7F) | ((32'(cfg.min_qp) & 32'h7F) << 8) |
              ((32'(cfg.max_qp) & 32'h7F) << 16));
    reg_write(
        RegRcMode,
        32'(cfg.rc_mode) | (32'(cfg.aq) << 4) | (32'(cfg.roi) << 5) | (32'(cfg.qg_depth) << 8));
    reg_write(RegRcFrameBits, 32'(cfg.rc_frame_bits));
    reg_write(RegRcCtuBits, 32'(cfg.rc_ctu_bits));
    reg_write(RegRcPeakBits, 32'(cfg.rc_peak_bits));
    reg_write(RegGop, (32'(cfg.idr_period) & 32'hFFFF) | (32'(cfg.refresh_width) << 16));
    reg_write(RegCoding,
              32'(cfg.sao) | (32'(cfg.dbk) << 1) | (32'(cfg.amp) << 2) |
              (32'(cfg.tmvp) << 3) | (32'(cfg.stream) << 4) | (32'(cfg.ring) << 5));
    reg_write_checked(RegSrcStride, 32'(cfg.stride));
    reg_write_addr(RegRec0YLo, region_base(RegionRec0Y));
    reg_write_addr(RegRec0CLo, region_base(RegionRec0C));
    reg_write_addr(RegRec1YLo, region_base(RegionRec1Y));
    reg_write_addr(RegRec1CLo, region_base(RegionRec1C));
    reg_write_checked(RegRecStride, 32'(cfg.stride));
    reg_write_addr(RegMv0Lo, region_base(RegionMv0));
    reg_write_addr(RegMv1Lo, region_base(RegionMv1));
    reg_write_checked(RegMvStride, 32'(cfg.mv_stride));
    reg_write_addr(RegRoiLo, region_base(RegionRoi));
    reg_write_checked(RegRoiStride, 32'(roi_stride));
    reg_write_addr(RegRingLo, region_base(RegionRing));
    reg_write_checked(RegRingSize, 32'(cfg.ring_size));
    ring_rdptr = '0;
    ring_size_active = cfg.ring_size;
    reg_write(RegRingRdPtr, ring_rdptr);
    reg_write(RegCtrl, 32'h1 | (32'(cfg.row_sync) << 1));
  endtask

  function automatic void setup_memory();
    int roi_stride = ((cfg.ctu_cols + 15) / 16) * 16;
    int roi_fd;
    string text;
    memory = new;
    for (int i = 0; i < 2; i++) begin
      region_e luma = i ? RegionRec1Y : RegionRec0Y;
      region_e chroma = i ? RegionRec1C : RegionRec0C;
      memory.add_window(region_base(luma), cfg.stride, cfg.row_bytes, cfg.height, i);
      memory.add_window(region_base(chroma), cfg.stride, cfg.row_bytes, cfg.height / 2, i);
      memory.add_window(region_base(i ? RegionMv1 : RegionMv0), cfg.mv_stride,
                        ((cfg.width + 15) / 16) * 8, (cfg.height + 15) / 16, i);
    end
    if (cfg.ring) memory.add_window(region_base(RegionRing), cfg.ring_size, cfg.ring_size, 1);

    // ROI map from the runner's file, all zero without one
    roi_fd = cfg.roi_file != "" ? $fopen(cfg.roi_file, "rb") : 0;
    if (cfg.roi_file != "" && roi_fd == 0) tb_error($sformatf("cannot open %s", cfg.roi_file));
    for (int y = 0; y < cfg.ctu_rows; y++) begin
      for (int x = 0; x < roi_stride; x++) begin
        int value = 0;
        if (roi_fd != 0 && x < cfg.ctu_cols) begin
          value = $fgetc(roi_fd);
          if (value < 0) begin
            tb_error($sformatf("%s is short", cfg.roi_file));
            value = 0;
          end
        end
        memory.write_byte(region_base(RegionRoi) + y * roi_stride + x, byte'(value));
      end
    end
    if (roi_fd != 0) $fclose(roi_fd);

    // Error ranges from the runner: START:LENGTH:KIND:FRAME, hex, hex, 1 read 2 write 3 both,
    // plus 4 for DECERR in place of SLVERR
    for (int i = 0; i < MaxErrorRanges; i++) begin
      longint unsigned start;
      longint unsigned length;
      int kind;
      int frame;
      if (!$value$plusargs($sformatf("error_range%0d=%%s", i), text)) continue;
      if ($sscanf(text, "%h:%h:%d:%d", start, length, kind, frame) != 4) begin
        tb_error($sformatf("error range %0d '%s' not understood", i, text));
        continue;
      end
      memory.add_error(start, length, kind[0], kind[1], kind[2], frame);
      tb_note($sformatf("error range 0x%010h + 0x%0h kind %0d frame %0d", start, length, kind, frame
              ));
    end
  endfunction

  // Both edges of rst_ni fall between clock edges, so the reset checks never race the flops
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait for a frame-done interrupt, clearing error interrupts on the way
  task automatic wait_frame_done(output bit done);
    logic [31:0] status;
    logic [31:0] errors;
    bit seen;
    done = 0;
    forever begin
      seen = 0;
      while (!seen && !reset_done) u_axil.wait_irq(1000, seen);
      if (reset_done) return;
      reg_read(RegIrqStatus, status);
      if (status == 0) begin
        tb_error("irq_o is high with IRQ_STATUS zero");
        repeat (100) @(posedge clk);
        continue;
      end
      reg_write(RegIrqStatus, status);
      if (status[2]) begin
        reg_read(RegErrStatus, errors);
        reg_write(RegErrStatus, errors);
        frame_errors[frames_done] = int'(errors) |
            (frame_errors.exists(frames_done) ? frame_errors[frames_done] : 0);
        tb_note($sformatf("frame %0d error status 0x%0h", frames_done, errors));
      end
      if (status[0]) begin
        done = 1;
        return;
      end
    end
  endtask

  // Slice segments of the frame just finished, checked for count, type and latency
  function automatic void check_frame_stream(int first_nal, int camera_frame);
    int row = 0;
    for (int i = first_nal; i < nals.size(); i++) begin
      if (nals[i].cut) continue;
      if (nals[i].nal_type != 1 && nals[i].nal_type != 19) continue;
      if (row == 0) begin
        if (nals[i].nal_type != (expect_idr ? 19 : 1))
          tb_error($sformatf(
                   "frame %0d has NAL type %0d, expected %0d",
                   frames_done,
                   nals[i].nal_type,
                   expect_idr ? 19 : 1
                   ));
        if (!nals[i].first_slice)
          tb_error($sformatf("frame %0d starts with a dependent slice segment", frames_done));
      end
      if (cfg.row_sync && cfg.row_pacing > 0 && row < cfg.ctu_rows) begin
        longint latency = row_pulse_cycle.exists(
            camera_frame * 64 + row
        ) ? nals[i].end_cycle - row_pulse_cycle[camera_frame*64+row] : -1;
        if (latency < 0)
          tb_error($sformatf(
                   "frame %0d row %0d left the block before its row-ready pulse", frames_done, row
                   ));
        if (latency > worst_latency) begin
          worst_latency = latency;
          worst_latency_row = row;
        end
        // A row over the bound is a missed target, which the latency check judges from
        // latency_failures in the status file, not a fault that the testbench found
        if (latency > latency_bound) begin
          latency_failures++;
          tb_note($sformatf(
                   "frame %0d row %0d latency %0d cycles over %0d",
                   frames_done,
                   row,
                   latency,
                   latency_bound
                   ));
        end
      end
      row++;
    end
    if (cfg.stream && row != cfg.ctu_rows)
      tb_error($sformatf(
               "frame %0d has %0d slice segments on the stream, expected %0d",
               frames_done,
               row,
               cfg.ctu_rows
               ));
  endfunction

  function automatic int count_slices(int first_nal);
    int count = 0;
    for (int i = first_nal; i < nals.size(); i++)
    if (!nals[i].cut && (nals[i].nal_type == 1 || nals[i].nal_type == 19)) count++;
    return count;
  endfunction

  // The frame-done interrupt should follow the last byte, so a late slice segment is an error
  task automatic wait_frame_stream(int first_nal);
    int waited = 0;
    if (!cfg.stream) return;
    while ((count_slices(
        first_nal
    ) < cfg.ctu_rows || u_sink.busy()) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited != 0 && count_slices(first_nal) >= cfg.ctu_rows)
      tb_error($sformatf(
               "frame %0d: last slice segment left %0d cycles after frame done", frames_done, waited
               ));
  endtask

  // Reconstruction read from memory in the source format
  function automatic void dump_reconstruction();
    region_e luma = rec_select ? RegionRec1Y : RegionRec0Y;
    region_e chroma = rec_select ? RegionRec1C : RegionRec0C;
    longint  missing = 0;
    for (int plane = 0; plane < 2; plane++) begin
      longint unsigned base = region_base(plane ? chroma : luma);
      int rows = plane ? cfg.height / 2 : cfg.height;
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < cfg.row_bytes; x++) begin
          longint unsigned addr = base + longint'(y) * cfg.stride + x;
          if (!memory.is_written(addr)) missing++;
          $fwrite(rec_fd, "%c", memory.read_byte(addr));
        end
      end
    end
    // A write answered with an error leaves memory as it was
    if (missing != 0 && !memory.err_hits_write.exists(memory.current_frame))
      tb_error($sformatf(
               "frame %0d: %0d reconstruction bytes were never written", frames_done, missing));
  endfunction

  // Motion field of the picture: every entry written, reserved bits zero, nothing inter in IDR
  function automatic void check_motion_field();
    longint unsigned base = region_base(rec_select ? RegionMv1 : RegionMv0);
    int missing = 0;
    int reserved = 0;
    int inter = 0;
    for (int y = 0; y < (cfg.height + 15) / 16; y++) begin
      for (int x = 0; x < (cfg.width + 15) / 16; x++) begin
        longint unsigned entry = base + longint'(y) * cfg.mv_stride + longint'(x) * 8;
        byte unsigned flags = memory.read_byte(entry + 4);
        bit complete = 1;
        bit spare = (flags & 8'hFE) != 0;
        for (int i = 0; i < 8; i++) complete &= memory.is_written(entry + i);
        for (int i = 5; i < 8; i++) spare |= memory.read_byte(entry + i) != 0;
        if (!complete) begin
          missing++;
          continue;
        end
        if (spare) reserved++;
        if (flags[0]) inter++;
      end
    end
    if (missing != 0 && !memory.err_hits_write.exists(memory.current_frame))
      tb_error($sformatf(
               "frame %0d: %0d motion-field entries were not written whole", frames_done, missing));
    if (reserved != 0)
      tb_error($sformatf(
               "frame %0d: %0d motion-field entries have reserved bits set", frames_done, reserved
               ));
    if (expect_idr && inter != 0)
      tb_error($sformatf(
               "frame %0d is IDR but %0d motion-field entries are marked inter", frames_done, inter
               ));
  endfunction

  function automatic void clear_reconstruction(bit select);
    memory.invalidate(region_base(select ? RegionMv1 : RegionMv0),
                      longint'(cfg.mv_stride) * ((cfg.height + 15) / 16));
    memory.invalidate(region_base(select ? RegionRec1Y : RegionRec0Y),
                      longint'(cfg.stride) * cfg.height);
    memory.invalidate(region_base(select ? RegionRec1C : RegionRec0C),
                      longint'(cfg.stride) * cfg.height / 2);
  endfunction

  task automatic flush_trace();
    @(posedge clk);
    trace_flush <= 1'b1;
    @(posedge clk);
    trace_flush <= 1'b0;
    @(posedge clk);
    foreach (trace_lines[i]) $fdisplay(trace_fd, "%s", trace_lines[i]);
    trace_lines.delete();
  endtask

  // Stream ring reader, moving the software read pointer
  task automatic drain_ring();
    logic [31:0] wrptr;
    int unsigned count;
    reg_read(RegRingWrPtr, wrptr);
    if (wrptr >= 32'(ring_size_active)) begin
      tb_error($sformatf("RING_WRPTR %0d is not below RING_SIZE %0d", wrptr, ring_size_active));
      return;
    end
    count = (int'(wrptr) + ring_size_active - int'(ring_rdptr)) % ring_size_active;
    for (int unsigned i = 0; i < count; i++)
      ring_bytes.push_back(memory.read_byte(
                           ring_base_active + ((ring_rdptr + i) % ring_size_active)));
    if (count != 0) begin
      ring_rdptr = wrptr;
      reg_write(RegRingRdPtr, ring_rdptr);
    end
  endtask

  initial begin
    if (cfg == null) begin
      cfg = new;
      cfg.load();
    end
    ring_size_active = cfg.ring_size;
    if (cfg.ring) begin
      @(posedge rst_n);
      forever begin
        repeat (cfg.ring_poll) @(posedge clk);
        if (rst_n && !ring_held) begin
          ring_draining = 1;
          drain_ring();
          ring_draining = 0;
        end
      end
    end
  end

  // Bursts open at the memory port, for a reset that waits for traffic
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + int'(axi_arvalid && axi_arready) -
          int'(axi_rvalid && axi_rready && axi_rlast);
      writes_open <= writes_open + int'(axi_awvalid && axi_awready) -
          int'(axi_bvalid && axi_bready);
    end
  end

  // Whether the traffic that reset_when asks for (bit 0 reads, bit 1 writes, bit 2 a stream
  // packet, bit 3 a reconstruction burst with beats to go) is in flight
  function automatic bit traffic_in_flight();
    return (!reset_when[0] || reads_open != 0) && (!reset_when[1] || writes_open != 0) &&
        (!reset_when[2] || u_sink.busy()) && (!reset_when[3] || rec_data_open());
  endfunction

  // A soft or hard reset in the middle of the chosen frame. With reset_when it waits past the
  // delay for that traffic, checked at falling edges, where every port transfer has settled.
  // The register port is taken for a hard reset only once the traffic is there, and the
  // traffic is checked again at the edge after, because the main sequence needs the port to
  // see the frame end while we wait.
  task automatic mid_frame_reset(input int first_nal);
    logic [31:0] value;
    bit locked = 0;
    repeat (reset_cycles) @(posedge clk);
    if (hard_reset || reset_when != 0) begin
      do begin
        if (locked) u_axil.unlock();
        locked = 0;
        @(negedge clk);
        while (!traffic_in_flight() && frames_done == reset_frame) @(negedge clk);
        if (hard_reset && frames_done == reset_frame) begin
          u_axil.lock();
          locked = 1;
          @(negedge clk);
        end
      end while (locked && !traffic_in_flight() && frames_done == reset_frame);
    end
    if (frames_done != reset_frame) begin
      tb_error($sformatf(
               "frame %0d finished before the reset %0d cycles after its doorbell%0s",
               reset_frame,
               reset_cycles,
               reset_when != 0 ? " and the traffic it waits for" : ""
               ));
      if (locked) u_axil.unlock();
      return;
    end
    tb_note($sformatf(
            "%s reset in frame %0d, stream at byte %0d, %0d read and %0d write bursts open%0s",
            hard_reset ? "hard" : "soft",
            reset_frame,
            stream_bytes.size(),
            reads_open,
            writes_open,
            u_sink.busy() ? ", inside a NAL unit" : ""
            ));
    reset_done = 1;

    // The next access is on the port for the first clock edge after the reset and must
    // complete normally. The register port is held through a block reset, so no access of the
    // main sequence is cut by it. Nothing blocks between the release of the port and the read,
    // so no other process takes the port in between.
    if (hard_reset) begin
      void'(u_sink.mark_cut());
      rst_n = 1'b0;
      repeat (20) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      u_axil.unlock();
      check_reset_values();
    end else begin
      reg_write(RegCmd, 32'h4);
      void'(u_sink.mark_cut());
      reg_read(RegCtrl, value, 1'b1);
      if (value !== (32'h1 | (32'(cfg.row_sync) << 1)))
        tb_error($sformatf("CTRL reads 0x%08h right after the soft reset", value));
    end
    u_trace.discard();
    reset_settled = 1;
  endtask

  // Remove what the frame cut by a reset left on the stream and in the trace
  task automatic drop_cut_frame(int stream_mark, int nal_mark);
    logic [31:0] status;
    int waited = 0;
    while (u_sink.busy() && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    if (u_sink.busy()) tb_error("the NAL unit cut by the reset did not end with tlast");
    waiting_for = "the pipeline to clear after the reset";
    do begin
      repeat (10) @(posedge clk);
      reg_read(RegStatus, status);
      waited += 10;
    end while ((status[0] || status[4]) && waited < DrainLimit);
    if (status[0] || status[4])
      tb_error($sformatf("STATUS 0x%0h: still busy after the reset", status));
    reg_read(RegIrqStatus, status);
    if (status[0])
      tb_error(
          "FRAME_DONE is set after the reset, so the picture drained before the reset took effect");
    reg_write(RegIrqStatus, status);
    tb_note($sformatf(
            "dropping %0d stream bytes of the cut frame", stream_bytes.size() - stream_mark));
    while (stream_bytes.size() > stream_mark) void'(stream_bytes.pop_back());
    while (nals.size() > nal_mark) void'(nals.pop_back());
    trace_lines.delete();
  endtask

  // Frame loop
  initial begin
    static int frame = 0;
    string text;
    if (cfg == null) begin
      cfg = new;
      cfg.load();
    end
    // A falling edge before the first clock edge, so every asynchronously reset flop is reset
    // even when it starts from a random value. Verilator misses an edge at time 0.
    #1 rst_n = 1'b0;
    void'($urandom(cfg.seed));
    latency_bound = longint'(cfg.ctu_cols + 8) * SlotCycles;
    if ($value$plusargs("soft_reset=%s", text) || $value$plusargs("hard_reset=%s", text)) begin
      hard_reset = $test$plusargs("hard_reset=");
      if ($sscanf(text, "%d:%d", reset_frame, reset_cycles) != 2)
        tb_error($sformatf("reset setting '%s' not understood", text));
      void'($value$plusargs("reset_when=%d", reset_when));
    end
    setup_memory();
    rec_fd   = $fopen({cfg.out_prefix, ".yuv"}, "wb");
    trace_fd = $fopen({cfg.out_prefix, ".trace"}, "w");
    if (rec_fd == 0 || trace_fd == 0) tb_error("cannot open the output files");
    tb_note($sformatf(
            "%0dx%0d %s, %0d frames, QP %0d",
            cfg.width,
            cfg.height,
            cfg.p010 ? "P010" : "NV12",
            cfg.frames,
            cfg.qp
            ));

    apply_reset(20);
    waiting_for = "register access after reset";
    check_reset_values();
    program_registers();

    while (frame < cfg.frames) begin
      automatic int stream_mark = stream_bytes.size();
      automatic int nal_mark = nals.size();
      automatic int camera = camera_frames;
      automatic bit done;
      automatic logic [31:0] value;

      // Camera frame into the buffer that is not being encoded, unless the camera opened it
      // already behind the frame before
      waiting_for = $sformatf("the source of frame %0d", frame);
      if (camera_ahead) begin
        camera_ahead = 0;
        camera_frames++;
      end else begin
        while (source_busy) @(posedge clk);
        source_busy = 1;
        camera_frames++;
        // With camera_lead 1 the next source frame opens at the last row pulse of this one,
        // while this picture runs. With camera_lead 2 the first source frame opens again that
        // way before the first doorbell, so the first picture binds the second copy.
        camera_ahead = cfg.camera_lead == 1 && cfg.row_sync && frame % 2 == 0 &&
            frame + 1 < cfg.frames;
        camera_again = cfg.camera_lead == 2 && cfg.row_sync && frame == 0;
        fork
          begin
            u_source.run_frame(frame, camera % 2, camera, camera_ahead || camera_again,
                               camera_again ? frame : frame + 1);
            source_busy = 0;
          end
        join_none
        if (cfg.row_sync) begin
          @(negedge src_frame_start);
          if (camera_again) begin
            @(negedge src_frame_start);
            camera = camera_frames;
            camera_frames++;
          end
        end else begin
          while (source_busy) @(posedge clk);
        end
      end

      // Doorbell
      frame_first_nal = nal_mark;
      frame_first_byte[frame] = stream_mark;
      frame_camera = camera;
      frame_index = frame;
      clear_reconstruction(rec_select);
      u_trace.start_frame();
      memory.current_frame = frame;
      memory.active_group = int'(rec_select);
      reg_write_addr(RegSrcYLo, region_base((camera % 2) ? RegionSrc1Y : RegionSrc0Y));
      reg_write_addr(RegSrcCLo, region_base((camera % 2) ? RegionSrc1C : RegionSrc0C));
      before_doorbell(frame);
      reg_write(RegCmd, 32'h1 | (cfg.force_idr.exists(frame) ? 32'h2 : 32'h0));
      expect_idr = after_reset || cfg.force_idr.exists(frame) ||
          memory.err_hits_read.exists(frame - 1) || memory.err_hits_write.exists(frame - 1) ||
          (cfg.idr_period != 0 && ((previous_poc + 1) & 16'hFFFF) == cfg.idr_period) ||
          picture_parameters_changed();
      after_doorbell(frame);
      expect_poc = expect_idr ? 0 : (previous_poc + 1) & 16'hFFFF;
      waiting_for = $sformatf("frame-done interrupt of frame %0d", frame);
      if (frame == reset_frame && !reset_done)
        fork
          mid_frame_reset(nal_mark);
        join_none

      wait_frame_done(done);
      if (reset_done && frame == reset_frame) begin
        wait (reset_settled);
        if (hard_reset) begin
          frames_since_reset = 0;
          program_registers();
        end
        drop_cut_frame(stream_mark, nal_mark);
        forget_held_slot();
        while (source_busy) @(posedge clk);
        rec_select  = 0;
        after_reset = 1;
        ring_rdptr  = '0;
        ring_bytes.delete();
        reset_frame = next_reset_frame(frame);
        reset_done  = 0;
        reset_settled = 0;
        continue;
      end
      if (!done) break;

      flush_trace();
      wait_frame_stream(nal_mark);
      check_frame_stream(nal_mark, camera);
      dump_reconstruction();
      check_motion_field();
      if (cfg.camera_lead != 0) begin
        reg_read(RegStatus, value);
        if (value[23:16] != 8'(camera + 1))
          tb_error($sformatf(
                   "STATUS.BOUND_SEQ %0d after frame %0d, expected source frame %0d",
                   value[23:16],
                   frame,
                   camera + 1
                   ));
      end
      reg_read(RegFrameCount, value);
      text = $sformatf("frame %0d done at cycle %0d: FRAME_COUNT %0d", frame, cycle, value);
      if (value != frames_since_reset + 1)
        tb_error($sformatf("FRAME_COUNT %0d after %0d pictures", value, frames_since_reset + 1));
      reg_read(RegPoc, value);
      text = {text, $sformatf(" POC 0x%0h", value)};
      if (value[15:0] != 16'(expect_poc) || value[16] != expect_idr || value[17] != rec_select)
        tb_error($sformatf(
                 "POC register 0x%0h, expected POC %0d IDR %0d REC_SEL %0d",
                 value,
                 expect_poc,
                 expect_idr,
                 rec_select
                 ));
      reg_read(RegRowStatus, value);
      if (value[5:0] != 6'(cfg.ctu_rows))
        tb_error($sformatf(
                 "ROW_STATUS.ROWS_DONE %0d after the frame, expected %0d", value[5:0], cfg.ctu_rows
                 ));
      reg_read(RegLastFrameBits, value);
      text = {
        text, $sformatf(" bits %0d stream bytes %0d", value, stream_bytes.size() - stream_mark)
      };
      tb_note(text);
      rec_select   = !rec_select;
      previous_poc = expect_poc;
      after_reset  = 0;
      frames_since_reset++;
      frames_done++;
      frame++;
    end

    finish_run(frames_done == cfg.frames ? "" : waiting_for);
  end

  // The ring equals the stream, except that a ring write error in frame F drops the rest of F
  // from the failed line on, and the ring goes on with the next access unit
  function automatic void check_ring();
    int cut = ring_bytes.size();
    int resume = stream_bytes.size();
    int error_frame = -1;
    foreach (memory.err_hits_ring[f]) begin
      error_frame = f;
      break;
    end
    if (error_frame >= 0) begin
      if (frame_first_byte.exists(error_frame + 1)) resume = frame_first_byte[error_frame+1];
      cut = ring_bytes.size() - (stream_bytes.size() - resume);
      if (cut < frame_first_byte[error_frame] - 15 || cut > resume) begin
        tb_error($sformatf(
                 "ring holds %0d bytes: after the ring error of frame %0d it should keep the stream up to a byte between %0d and %0d and go on from byte %0d",
                 ring_bytes.size(),
                 error_frame,
                 frame_first_byte[error_frame] - 15,
                 resume,
                 resume
                 ));
        return;
      end
      tb_note($sformatf(
              "ring error in frame %0d: the ring keeps %0d bytes of the frame's %0d",
              error_frame,
              cut - frame_first_byte[error_frame],
              resume - frame_first_byte[error_frame]
              ));
    end else if (ring_bytes.size() != stream_bytes.size()) begin
      tb_error($sformatf(
               "ring holds %0d bytes, the stream %0d", ring_bytes.size(), stream_bytes.size()));
      return;
    end
    for (int i = 0; i < ring_bytes.size(); i++) begin
      int at = i < cut ? i : resume + (i - cut);
      if (ring_bytes[i] != stream_bytes[at]) begin
        tb_error($sformatf("ring byte %0d differs from stream byte %0d", i, at));
        break;
      end
    end
  endfunction

  // Watchdog: a hang fails the run
  always @(posedge clk) begin
    if (cycle > cfg.max_cycles) finish_run(waiting_for);
  end

  task automatic finish_run(string stuck);
    int fd;
    logic [31:0] max_slot = '1;
    string stream_name = {cfg.out_prefix, ".hevc"};
    if (stuck != "") begin
      tb_error($sformatf("TIMEOUT after %0d cycles waiting for %s", cycle, stuck));
      tb_note($sformatf(
              "%0d of %0d frames done, %0d slots, last CTU in S4 %0d, %0d stream bytes",
              frames_done,
              cfg.frames,
              slot_count,
              u_trace.last_ctu(),
              stream_bytes.size()
              ));
      tb_note(
          $sformatf(
          "%0d read and %0d write bursts taken by the memory", u_mem.read_bursts, u_mem.write_bursts
          ));
    end else begin
      reg_read(RegMaxSlot, max_slot);
      tb_note($sformatf(
              "MAX_SLOT %0d cycles, limit %0d, longest slot seen here %0d",
              max_slot,
              SlotCycles,
              tb_max_slot
              ));
      if (tb_max_slot > max_slot)
        tb_error($sformatf(
                 "MAX_SLOT %0d is below the slot of %0d cycles seen at the slot pulses",
                 max_slot,
                 tb_max_slot
                 ));
      if (cfg.ring) drain_ring();
      foreach (memory.err_hits_read[f])
      if (!frame_errors.exists(f) || frame_errors[f][0] == 0)
        tb_error($sformatf(
                 "frame %0d got %0d read error responses but ERR_STATUS.AXI_READ stayed clear",
                 f,
                 memory.err_hits_read[f]
                 ));
      foreach (memory.err_hits_write[f])
      if (!frame_errors.exists(f) || frame_errors[f][1] == 0)
        tb_error($sformatf(
                 "frame %0d got %0d write error responses but ERR_STATUS.AXI_WRITE stayed clear",
                 f,
                 memory.err_hits_write[f]
                 ));
    end

    // Stream from the AXI4-Stream port, or from the ring when that is the only output
    fd = $fopen(stream_name, "wb");
    if (cfg.stream) begin
      foreach (stream_bytes[i]) $fwrite(fd, "%c", stream_bytes[i]);
      if (cfg.ring && stuck == "") check_ring();
    end else begin
      foreach (ring_bytes[i]) $fwrite(fd, "%c", ring_bytes[i]);
    end
    $fclose(fd);
    if (stream_bytes.size() == 0 && ring_bytes.size() == 0) tb_error("no stream bytes");
    if (memory.unwritten_reads != 0)
      tb_note($sformatf("%0d read beats touched bytes never written", memory.unwritten_reads));
    foreach (memory.unwritten_by_region[region]) begin
      region_e named = region_e'(region);
      string   name = (region >= 0 && region < NumRegions) ? named.name() : "unmapped";
      tb_note($sformatf(
              "  %0d in %s, the first at 0x%010h",
              memory.unwritten_by_region[region],
              name,
              memory.first_unwritten[region]
              ));
    end
    tb_note($sformatf("most reads outstanding %0d", u_mem.max_reads_seen));

    fd = $fopen({cfg.out_prefix, ".status"}, "w");
    $fdisplay(fd, "frames_done = %0d", frames_done);
    $fdisplay(fd, "frames = %0d", cfg.frames);
    $fdisplay(fd, "cycles = %0d", cycle);
    $fdisplay(fd, "timeout = %0d", stuck != "");
    $fdisplay(fd, "max_slot = %0d", (stuck == "") ? int'(max_slot) : -1);
    $fdisplay(fd, "tb_max_slot = %0d", tb_max_slot);
    $fdisplay(fd, "slots = %0d", slot_count);
    $fdisplay(fd, "max_row_latency = %0d", worst_latency);
    $fdisplay(fd, "max_row_latency_row = %0d", worst_latency_row);
    $fdisplay(fd, "latency_bound = %0d", latency_bound);
    $fdisplay(fd, "latency_failures = %0d", latency_failures);
    $fdisplay(fd, "stream_bytes = %0d", stream_bytes.size());
    $fdisplay(fd, "ring_bytes = %0d", ring_bytes.size());
    foreach (frame_errors[i]) $fdisplay(fd, "error_frame = %0d 0x%0h", i, frame_errors[i]);
    $fdisplay(fd, "tb_errors = %0d", error_count);
    $fclose(fd);
    $fclose(rec_fd);
    $fclose(trace_fd);

    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
      $fatal(1, "testbench found errors");
    end
  endtask

  // Shadow register writes between pictures, from +changes=FRAME:KEY:VALUE,...
  int              change_frame[$];
  string           change_key[$];
  int              change_value[$];
  bit              changes_loaded = 0;
  bit              parameters_changed = 0;
  bit              changes_written = 0;
  bit              have_parameters = 0;
  logic     [47:0] previous_parameters;
  bit              ring_restart = 0;
  int              ring_check_size = 0;
  longint unsigned ring_check_base = region_base(RegionRing);
  int              ring_check_frame = -1;
  int              ring_outside_reported = 0;

  function automatic void load_changes();
    string text;
    string fields[$];
    int start = 0;
    changes_loaded = 1;
    if (!$value$plusargs("changes=%s", text)) return;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != "," && text[i] != ":") continue;
      fields.push_back(text.substr(start, i - 1));
      start = i + 1;
    end
    if (fields.size() % 3 != 0) begin
      tb_error($sformatf("changes '%s' not understood", text));
      return;
    end
    for (int i = 0; i < fields.size(); i += 3) begin
      change_frame.push_back(fields[i].atoi());
      change_key.push_back(fields[i+1]);
      change_value.push_back(fields[i+2].atoi());
    end
  endfunction

  function automatic bit picture_parameters_changed();
    return parameters_changed;
  endfunction

  // Fields of the active configuration that the parameter sets carry, after the clamps
  function automatic logic [47:0] parameter_fields();
    int qg_depth = cfg.qg_depth == 3 ? 2 : cfg.qg_depth;
    return {11'(cfg.width), 11'(cfg.height), 8'(cfg.conf_right), 8'(cfg.conf_bottom),
            1'(cfg.p010), cfg.sao, cfg.dbk, cfg.amp, cfg.tmvp, 2'(qg_depth), 3'b0};
  endfunction

  task automatic wait_picture_started(int frame);
    logic [31:0] status;
    int reads = 0;
    do begin
      reg_read(RegStatus, status);
      reads++;
    end while (status[1] && reads < 1000);
    if (status[1]) tb_error($sformatf("frame %0d has not started 1,000 reads after its doorbell",
                                      frame));
  endtask

  // Rule 5 of the picture sequence, and a new ring size taken with the ring empty
  task automatic before_doorbell(int frame);
    logic [31:0] rdptr;
    logic [31:0] wrptr;
    logic [47:0] fields;
    if (!changes_loaded) load_changes();
    fields = parameter_fields();
    parameters_changed = have_parameters && fields != previous_parameters;
    previous_parameters = fields;
    have_parameters = 1;

    ring_restart = 0;
    foreach (change_frame[i]) begin
      if (change_frame[i] != frame || change_key[i] != "ring_size") continue;
      if (!cfg.ring || change_value[i] == ring_size_active) continue;
      wait (!ring_draining);
      ring_held = 1;
      drain_ring();
      reg_read(RegRingRdPtr, rdptr);
      reg_read(RegRingWrPtr, wrptr);
      if (rdptr != wrptr)
        tb_error($sformatf("frame %0d: ring not empty before the restart, RDPTR %0d WRPTR %0d",
                           frame, rdptr, wrptr));
      cfg.ring_size = change_value[i];
      reg_write_checked(RegRingSize, 32'(cfg.ring_size));
      ring_restart = 1;
      tb_note($sformatf("frame %0d: RING_SIZE %0d with the ring empty at offset %0d", frame,
                        cfg.ring_size, wrptr));
    end

    // Lines of this picture are checked against its own ring
    ring_check_size  = cfg.ring_size;
    ring_check_base  = region_base(RegionRing);
    ring_check_frame = frame;
  endtask

  // Both ring pointers return to 0 at the start of a restart picture, and the shadow writes of
  // the next picture go in while this one runs
  task automatic after_doorbell(int frame);
    logic [31:0] rdptr;
    logic [31:0] wrptr;
    bit started = 0;
    if (ring_restart) begin
      wait_picture_started(frame);
      started = 1;
      reg_read(RegRingRdPtr, rdptr);
      reg_read(RegRingWrPtr, wrptr);
      if (rdptr != 0 || wrptr >= 32'(cfg.ring_size))
        tb_error($sformatf(
                 "frame %0d restarts the ring but reads RING_RDPTR %0d RING_WRPTR %0d, expected 0 and below RING_SIZE %0d",
                 frame, rdptr, wrptr, cfg.ring_size));
      ring_rdptr = '0;
      ring_size_active = cfg.ring_size;
      ring_base_active = region_base(RegionRing);
      ring_held = 0;
    end

    changes_written = 0;
    foreach (change_frame[i]) begin
      if (change_frame[i] != frame + 1 || change_key[i] == "ring_size") continue;
      if (!started) wait_picture_started(frame);
      started = 1;
      changes_written = 1;
      case (change_key[i])
        "sao": cfg.sao = change_value[i][0];
        "dbk": cfg.dbk = change_value[i][0];
        "amp": cfg.amp = change_value[i][0];
        "tmvp": cfg.tmvp = change_value[i][0];
        "qg_depth": cfg.qg_depth = change_value[i];
        default: tb_error($sformatf("change of '%s' not understood", change_key[i]));
      endcase
      tb_note($sformatf("frame %0d running: %s = %0d for frame %0d", frame, change_key[i],
                        change_value[i], frame + 1));
    end
    if (changes_written) begin
      reg_write(RegRcMode, 32'(cfg.rc_mode) | (32'(cfg.aq) << 4) | (32'(cfg.roi) << 5) |
                (32'(cfg.qg_depth) << 8));
      reg_write(RegCoding, 32'(cfg.sao) | (32'(cfg.dbk) << 1) | (32'(cfg.amp) << 2) |
                (32'(cfg.tmvp) << 3) | (32'(cfg.stream) << 4) | (32'(cfg.ring) << 5));
    end
  endtask

  // Every ring line within RING base to RING base + RING_SIZE - 1 of the picture in flight
  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready && ring_check_frame >= 0 &&
        ((axi_awaddr - MapBase) >> RegionLog2) == longint'(RegionRing)) begin
      longint unsigned first;
      longint unsigned last;
      first = longint'(axi_awaddr);
      last  = first + (longint'(axi_awlen) + 1) * 16 - 1;
      if ((first < ring_check_base || last >= ring_check_base + ring_check_size) &&
          ring_outside_reported < 10) begin
        ring_outside_reported++;
        tb_error($sformatf(
                 "frame %0d: ring burst at offset %0d to %0d, outside its %0d-byte ring",
                 ring_check_frame, longint'(first - ring_check_base),
                 longint'(last - ring_check_base), ring_check_size));
      end
    end
  end

  // Soft reset edge for the memory model
  // A CMD.SOFT_RESET write takes effect at the edge at which BVALID rises, so the first sample
  // that shows BVALID high names the edge before it.
  logic [AxilAddrW-1:0] last_write_addr = '0;
  logic [31:0] last_write_data = '0;
  logic [3:0] last_write_strb = '0;
  bit axil_bvalid_before = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axil_bvalid_before = 0;
    end else begin
      if (axil_bvalid && !axil_bvalid_before &&
          last_write_addr[AxilAddrW-1:2] == RegCmd[AxilAddrW-1:2] && last_write_strb[0] &&
          last_write_data[2])
        u_mem.soft_reset_taken();
      if (axil_awvalid && axil_awready) last_write_addr = axil_awaddr;
      if (axil_wvalid && axil_wready) begin
        last_write_data = axil_wdata;
        last_write_strb = axil_wstrb;
      end
      axil_bvalid_before = axil_bvalid;
    end
  end

  // Reconstruction bursts with beats to go, as the memory model holds them
  function automatic bit rec_data_open();
    foreach (u_mem.writes[i]) begin
      longint unsigned addr = u_mem.writes[i].line << 4;
      if (addr >= region_base(RegionRec0Y) && addr < region_base(RegionMv0)) return 1;
    end
    return 0;
  endfunction

  // Repeated resets of one frame
  // Each repeat moves the reset by up to 63 cycles, so it meets the memory traffic at another
  // phase.
  int resets_repeated = 0;

  function automatic int next_reset_frame(int frame);
    int repeats = 0;
    void'($value$plusargs("reset_repeat=%d", repeats));
    if (resets_repeated >= repeats) return -1;
    resets_repeated++;
    reset_cycles += int'($urandom_range(63, 0));
    return frame;
  endfunction

  // Held tready
  bit tready_hold_armed = 0;

  always @(posedge clk) begin
    if (!tready_hold_armed && u_sink.hold_frame >= 0 && frame_index == u_sink.hold_frame) begin
      tready_hold_armed = 1;
      u_sink.hold_tready(reset_frame >= 0 ? -1 : cycle + u_sink.hold_cycles);
      tb_note($sformatf("tready held low from the doorbell of frame %0d", frame_index));
    end
  end

  // The held output stalls the slot in flight for as long as the hold lasts, which the slot
  // limit does not cover. MAX_SLOT and our own record start again once the cut picture is gone.
  task automatic forget_held_slot();
    if (!tready_hold_armed) return;
    reg_write(RegMaxSlot, 32'h0);
    tb_max_slot = 0;
    last_slot_cycle = -1;
  endtask

endmodule
