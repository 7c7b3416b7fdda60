// Unit testbench of alr_ctl
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_ctl;
  import alr_pkg::*;

  localparam int unsigned MaxDelay = 12;

  // Bases and strides whose bits 3:0 read as zero
  localparam logic [11:0] AlignedRegs[14] = '{
      RegSrcYLo,
      RegSrcCLo,
      RegSrcStride,
      RegRec0YLo,
      RegRec0CLo,
      RegRec1YLo,
      RegRec1CLo,
      RegRecStride,
      RegMv0Lo,
      RegMv1Lo,
      RegMvStride,
      RegRoiLo,
      RegRoiStride,
      RegRingLo
  };

  localparam logic [11:0] AddrRegs[26] = '{
      RegSrcYLo,
      RegSrcYHi,
      RegSrcCLo,
      RegSrcCHi,
      RegSrcStride,
      RegRec0YLo,
      RegRec0YHi,
      RegRec0CLo,
      RegRec0CHi,
      RegRec1YLo,
      RegRec1YHi,
      RegRec1CLo,
      RegRec1CHi,
      RegRecStride,
      RegMv0Lo,
      RegMv0Hi,
      RegMv1Lo,
      RegMv1Hi,
      RegMvStride,
      RegRoiLo,
      RegRoiHi,
      RegRoiStride,
      RegRingLo,
      RegRingHi,
      RegRingSize,
      RegRingRdPtr
  };

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1.25 clk_i = ~clk_i;

  int unsigned cyc = 0;
  always @(posedge clk_i) cyc <= cyc + 1;

  // Ports
  logic       [AxilAddrW-1:0] awaddr = '0;
  logic                       awvalid = 1'b0;
  logic                       awready;
  logic       [AxilDataW-1:0] wdata = '0;
  logic       [          3:0] wstrb = '0;
  logic                       wvalid = 1'b0;
  logic                       wready;
  logic       [          1:0] bresp;
  logic                       bvalid;
  logic                       bready = 1'b0;
  logic       [AxilAddrW-1:0] araddr = '0;
  logic                       arvalid = 1'b0;
  logic                       arready;
  logic       [AxilDataW-1:0] rdata;
  logic       [          1:0] rresp;
  logic                       rvalid;
  logic                       rready = 1'b0;

  logic                       src_frame_start = 1'b0;
  logic                       src_row_ready = 1'b0;
  logic                       irq;
  logic                       clear;
  frame_cfg_t                 cfg;
  logic                       frame_start;
  logic                       slot_start;
  token_vec_t                 tokens;
  logic       [          6:0] auto_done = '0;
  logic       [          6:0] manual_done = '0;
  logic       [          6:0] done;
  logic                       wr_idle = 1'b1;
  logic                       rd_err = 1'b0;
  logic                       wr_err = 1'b0;
  logic                       ring_err = 1'b0;
  logic                       out_idle = 1'b1;
  logic                       stub_row_done = 1'b0;
  logic                       manual_row_done = 1'b0;
  logic                       row_done;
  logic                       ctu_bits_valid = 1'b0;
  ctu_bits_t                  ctu_bits = '0;
  logic       [         31:0] ring_rdptr;
  logic       [         31:0] ring_wrptr = 32'h0000_0120;

  assign done = auto_done | manual_done;
  assign row_done = stub_row_done | manual_row_done;

  alr_ctl u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (3'd0),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (3'd0),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
      .src_frame_start_i(src_frame_start),
      .src_row_ready_i  (src_row_ready),
      .irq_o            (irq),
      .clear_o          (clear),
      .cfg_o            (cfg),
      .frame_start_o    (frame_start),
      .slot_start_o     (slot_start),
      .tokens_o         (tokens),
      .fetch_done_i     (done[0]),
      .ime_done_i       (done[1]),
      .intra_done_i     (done[2]),
      .rc_done_i        (done[3]),
      .md_done_i        (done[4]),
      .lf_done_i        (done[5]),
      .cabac_done_i     (done[6]),
      .wr_idle_i        (wr_idle),
      .rd_err_i         (rd_err),
      .wr_err_i         (wr_err),
      .ring_err_i       (ring_err),
      .out_idle_i       (out_idle),
      .row_done_i       (row_done),
      .ctu_bits_valid_i (ctu_bits_valid),
      .ctu_bits_i       (ctu_bits),
      .ring_rdptr_o     (ring_rdptr),
      .ring_wrptr_i     (ring_wrptr)
  );

  // Error accounting
  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR [%0d] %s", cyc, msg);
  endfunction

  function automatic void check_eq(input string what, input longint got, input longint exp);
    if (got != exp) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
    end
  endfunction

  // Register slave driver. Everything is driven and sampled at the falling edge.
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF, input int order = 0,
                            input logic [1:0] exp_resp = AxiRespOkay);
    bit aw_done;
    bit w_done;
    bit aw_take;
    bit w_take;
    int gap;
    aw_done = 0;
    w_done = 0;
    gap = (order == 0) ? 0 : 1 + $urandom_range(0, 3);
    @(negedge clk_i);
    if (order != 2) begin
      awaddr  = addr;
      awvalid = 1'b1;
    end
    if (order != 1) begin
      wdata  = data;
      wstrb  = strb;
      wvalid = 1'b1;
    end
    while (!(aw_done && w_done)) begin
      aw_take = awvalid && awready;
      w_take  = wvalid && wready;
      @(negedge clk_i);
      if (aw_take) begin
        awvalid = 1'b0;
        aw_done = 1;
      end
      if (w_take) begin
        wvalid = 1'b0;
        w_done = 1;
      end
      if (gap > 0) begin
        gap--;
      end else begin
        if (!aw_done && !awvalid) begin
          awaddr  = addr;
          awvalid = 1'b1;
        end
        if (!w_done && !wvalid) begin
          wdata  = data;
          wstrb  = strb;
          wvalid = 1'b1;
        end
      end
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk_i);
    check_eq($sformatf("bresp of write 0x%03h", addr), bresp, exp_resp);
    @(negedge clk_i);
    bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           input logic [1:0] exp_resp = AxiRespOkay);
    @(negedge clk_i);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk_i);
    @(negedge clk_i);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk_i);
    data = rdata;
    check_eq($sformatf("rresp of read 0x%03h", addr), rresp, exp_resp);
    @(negedge clk_i);
    rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] exp,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] value;
    axil_read(addr, value);
    check_eq($sformatf("register 0x%03h", addr), value & mask, exp & mask);
  endtask

  // Write presented with both channels at once on an idle slave. It returns at
  // the falling edge before its effect edge, so an event driven right after the
  // return is sampled at that edge. An optional frame start goes out with the
  // write, which lets a picture start at the effect edge.
  task automatic axil_write_aligned(input logic [11:0] addr, input logic [31:0] data,
                                    input bit frame_pulse = 0);
    @(negedge clk_i);
    if (!(awready && wready) || bvalid) begin
      fail("aligned write: slave not idle");
    end
    awaddr = addr;
    awvalid = 1'b1;
    wdata = data;
    wstrb = 4'hF;
    wvalid = 1'b1;
    src_frame_start = frame_pulse;
    @(negedge clk_i);
    awvalid = 1'b0;
    wvalid = 1'b0;
    src_frame_start = 1'b0;
    fork
      begin
        bready = 1'b1;
        while (!bvalid) @(negedge clk_i);
        @(negedge clk_i);
        bready = 1'b0;
      end
    join_none
  endtask

  // Stage stubs: each stage with a valid token reports done after a random delay
  int unsigned       stage_delay          [7];
  bit                stage_manual         [7];
  int unsigned       max_delay = MaxDelay;
  ctu_token_t        cabac_token;
  int unsigned       out_busy = 0;
  int unsigned       wr_busy = 0;
  longint            bits_sum = 0;
  int unsigned       rows_done_count = 0;
  logic        [6:0] done_seen = '0;

  function automatic int stage_of(input int unit);
    return (unit == 0) ? 0 : (unit <= 3) ? 1 : unit - 2;
  endfunction

  always @(negedge clk_i) begin
    auto_done = '0;
    ctu_bits_valid = 1'b0;
    stub_row_done = 1'b0;
    if (!rst_ni || clear) begin
      for (int u = 0; u < 7; u++) stage_delay[u] = 0;
    end else if (slot_start) begin
      for (int u = 0; u < 7; u++) begin
        stage_delay[u] = (tokens[stage_of(u)].valid && !stage_manual[u]) ?
            1 + $urandom_range(0, max_delay - 1) : 0;
      end
      cabac_token = tokens[4];
    end else begin
      for (int u = 0; u < 7; u++) begin
        if (stage_delay[u] != 0) begin
          stage_delay[u]--;
          if (stage_delay[u] == 0) begin
            auto_done[u] = 1'b1;
            if (u == 6) begin
              ctu_bits_valid = 1'b1;
              ctu_bits.ctu_idx = cabac_token.ctu_idx;
              ctu_bits.bits = $urandom_range(0, 5000);
              bits_sum += ctu_bits.bits;
              stub_row_done = cabac_token.row_last;
              out_busy = $urandom_range(0, 20);
            end
            if (u == 5) begin
              wr_busy = $urandom_range(0, 30);
            end
          end
        end
      end
    end
    out_idle = (out_busy == 0);
    wr_idle  = (wr_busy == 0);
    if (out_busy != 0) out_busy--;
    if (wr_busy != 0) wr_busy--;
  end

  // Source driver with its own log of which frame each pulse went to
  int unsigned pulse_cyc[$];
  int unsigned frame_cyc[$];

  task automatic src_pulse(input bit frame, input bit row);
    @(negedge clk_i);
    src_frame_start = frame;
    src_row_ready   = row;
    @(negedge clk_i);
    src_frame_start = 1'b0;
    src_row_ready   = 1'b0;
  endtask

  task automatic src_rows(input int count, input int gap);
    repeat (count) begin
      src_pulse(0, 1);
      repeat (gap) @(negedge clk_i);
    end
  endtask

  // Row-credit model written from the interface specification. It runs one
  // cycle behind so that a drain can be seen on irq_o before it is applied.
  typedef struct {
    int seq;
    int rows;
  } sframe_t;

  sframe_t free_frames           [$];
  bit      bound_valid = 0;
  bit      bound_newest = 0;
  sframe_t bound_frame;
  int      model_seq = 0;
  int      model_overruns = 0;
  bit      row_sync_at_start = 0;
  bit      ctrl_row_sync = 0;
  bit      hist_frame            [4];
  bit      hist_row              [4];
  bit      hist_start            [4];
  bit      hist_irq              [4];
  bit      hist_clear            [4];
  bit      model_on = 1;

  bit      irq_means_done = 1;

  task automatic model_reset();
    free_frames.delete();
    bound_valid = 0;
    bound_newest = 0;
    model_seq = 0;
  endtask

  always @(posedge clk_i) begin
    int h0;
    int h1;
    int h2;
    h0 = cyc % 4;
    h1 = (cyc + 3) % 4;
    h2 = (cyc + 2) % 4;
    hist_frame[h0] = src_frame_start;
    hist_row[h0] = src_row_ready;
    hist_start[h0] = frame_start;
    hist_irq[h0] = irq;
    hist_clear[h0] = clear;
    if (!rst_ni) begin
      model_reset();
    end else if (model_on) begin
      // Edge that began the previous cycle: pulses driven two cycles back
      if (hist_clear[h1] || hist_clear[h2]) begin
        model_reset();
      end else begin
        if (hist_start[h1]) begin
          if (row_sync_at_start && free_frames.size() != 0) begin
            bound_frame  = free_frames[$];
            bound_valid  = 1;
            bound_newest = 1;
          end
          free_frames.delete();
        end
        if (irq_means_done && hist_irq[h0] && !hist_irq[h1]) begin
          bound_valid  = 0;
          bound_newest = 0;
        end
        if (hist_row[h2]) begin
          if (free_frames.size() != 0) begin
            free_frames[$].rows++;
          end else if (bound_valid && bound_newest) begin
            bound_frame.rows++;
          end
        end
        if (hist_frame[h2]) begin
          sframe_t fresh;
          model_seq = (model_seq + 1) % 256;
          fresh.seq = model_seq;
          fresh.rows = 0;
          bound_newest = 0;
          if (int'(bound_valid) + free_frames.size() == 2) begin
            void'(free_frames.pop_front());
            model_overruns++;
          end
          free_frames.push_back(fresh);
        end
      end
    end
    if (rst_ni && slot_start && tokens[0].valid && row_sync_at_start) begin
      if (!bound_valid || bound_frame.rows <= int'(tokens[0].ctu_y)) begin
        fail(
            $sformatf(
            "row %0d entered with %0d credits", tokens[0].ctu_y, bound_valid ? bound_frame.rows : -1
            ));
      end
    end
  end

  // Picture model
  typedef struct {
    bit first;
    bit force_idr;
    bit err_idr;
    int poc;
    bit rec_next;
    int refresh_next;
    int frame_num;
    logic [95:0] ps_fields;
    logic [71:0] ring;
  } seq_model_t;

  seq_model_t        sm;
  logic       [31:0] sw_regs     [logic [11:0]];
  bit                exp_idr;
  int                exp_poc;
  bit                exp_rec;
  int                exp_refresh;
  bit                exp_ring_restart;

  task automatic seq_reset();
    sm.first = 1;
    sm.force_idr = 0;
    sm.err_idr = 0;
    sm.poc = 0;
    sm.rec_next = 0;
    sm.refresh_next = 0;
    sm.frame_num = 0;
  endtask

  function automatic int act_dim(input int value, input int max_value);
    int even;
    even = value & 32'h7F8;
    return (even < 8) ? 8 : (even > max_value) ? max_value : even;
  endfunction

  function automatic logic [39:0] addr40(input logic [11:0] lo);
    return {sw_regs[lo+4][7:0], sw_regs[lo]};
  endfunction

  // Check of the active configuration against the shadow values written
  task automatic check_cfg();
    int width;
    int height;
    int cols;
    int idr_period;
    int refresh_width;
    logic [95:0] ps_fields;
    logic [71:0] ring;
    width = act_dim(sw_regs[RegPicSize][10:0], 1920);
    height = act_dim(sw_regs[RegPicSize][26:16], 1088);
    cols = (width + 31) / 32;
    idr_period = sw_regs[RegGop][15:0];
    refresh_width = sw_regs[RegGop][21:16];
    ps_fields = {32'(width), 32'(height), sw_regs[RegConfWin][23:16], sw_regs[RegConfWin][7:0],
                 sw_regs[RegFormat][0], sw_regs[RegCoding][3:0],
                 (sw_regs[RegRcMode][9:8] == 3) ? 2'd2 : sw_regs[RegRcMode][9:8], 9'd0};
    ring = {addr40(RegRingLo), sw_regs[RegRingSize][31:4], 4'd0};
    exp_idr = sm.first || sm.force_idr || sm.err_idr || ps_fields != sm.ps_fields ||
              (idr_period != 0 && ((sm.poc + 1) % 65536) == idr_period);
    exp_ring_restart = !sm.first && ring != sm.ring;
    exp_poc = exp_idr ? 0 : (sm.poc + 1) % 65536;
    exp_rec = sm.rec_next;
    exp_refresh = exp_idr ? 0 : sm.refresh_next;
    check_eq("cfg.width", cfg.width, width);
    check_eq("cfg.height", cfg.height, height);
    check_eq("cfg.ctu_cols", cfg.ctu_cols, cols);
    check_eq("cfg.ctu_rows", cfg.ctu_rows, (height + 31) / 32);
    check_eq("cfg.conf_right", cfg.conf_right, sw_regs[RegConfWin][7:0]);
    check_eq("cfg.conf_bottom", cfg.conf_bottom, sw_regs[RegConfWin][23:16]);
    check_eq("cfg.fmt", cfg.fmt, sw_regs[RegFormat][0]);
    check_eq("cfg.bit_depth", cfg.bit_depth, sw_regs[RegFormat][0] ? 10 : 8);
    check_eq("cfg.idr", cfg.idr, exp_idr);
    check_eq("cfg.slice_type", cfg.slice_type, exp_idr ? SliceI : SliceP);
    check_eq("cfg.poc", cfg.poc, exp_poc);
    check_eq("cfg.frame_num", cfg.frame_num, sm.frame_num);
    check_eq("cfg.init_qp", cfg.init_qp, sw_regs[RegQp][6:0]);
    check_eq("cfg.min_qp", cfg.min_qp, sw_regs[RegQp][14:8]);
    check_eq("cfg.max_qp", cfg.max_qp, sw_regs[RegQp][22:16]);
    check_eq("cfg.rc_mode", cfg.rc_mode,
             (sw_regs[RegRcMode][1:0] == 3) ? 0 : sw_regs[RegRcMode][1:0]);
    check_eq("cfg.qg_depth", cfg.qg_depth,
             (sw_regs[RegRcMode][9:8] == 3) ? 2 : sw_regs[RegRcMode][9:8]);
    check_eq("cfg.aq_en", cfg.aq_en, sw_regs[RegRcMode][4]);
    check_eq("cfg.roi_en", cfg.roi_en, sw_regs[RegRcMode][5]);
    check_eq("cfg.rc_frame_bits", cfg.rc_frame_bits, sw_regs[RegRcFrameBits]);
    check_eq("cfg.rc_ctu_bits", cfg.rc_ctu_bits, sw_regs[RegRcCtuBits][23:0]);
    check_eq("cfg.rc_peak_bits", cfg.rc_peak_bits, sw_regs[RegRcPeakBits]);
    check_eq("cfg.refresh_width", cfg.refresh_width, refresh_width);
    check_eq("cfg.refresh_col", cfg.refresh_col, exp_refresh);
    check_eq("cfg.sao_en", cfg.sao_en, sw_regs[RegCoding][0]);
    check_eq("cfg.dbk_en", cfg.dbk_en, sw_regs[RegCoding][1]);
    check_eq("cfg.amp_en", cfg.amp_en, sw_regs[RegCoding][2]);
    check_eq("cfg.tmvp_en", cfg.tmvp_en, sw_regs[RegCoding][3]);
    check_eq("cfg.stream_en", cfg.stream_en, sw_regs[RegCoding][4]);
    check_eq("cfg.ring_en", cfg.ring_en, sw_regs[RegCoding][5]);
    check_eq("cfg.src_y_base", cfg.src_y_base, addr40(RegSrcYLo));
    check_eq("cfg.src_c_base", cfg.src_c_base, addr40(RegSrcCLo));
    check_eq("cfg.src_stride", cfg.src_stride, sw_regs[RegSrcStride][15:0]);
    check_eq("cfg.rec_y_base", cfg.rec_y_base, addr40(exp_rec ? RegRec1YLo : RegRec0YLo));
    check_eq("cfg.rec_c_base", cfg.rec_c_base, addr40(exp_rec ? RegRec1CLo : RegRec0CLo));
    check_eq("cfg.ref_y_base", cfg.ref_y_base, addr40(exp_rec ? RegRec0YLo : RegRec1YLo));
    check_eq("cfg.ref_c_base", cfg.ref_c_base, addr40(exp_rec ? RegRec0CLo : RegRec1CLo));
    check_eq("cfg.rec_stride", cfg.rec_stride, sw_regs[RegRecStride][15:0]);
    check_eq("cfg.mv_wr_base", cfg.mv_wr_base, addr40(exp_rec ? RegMv1Lo : RegMv0Lo));
    check_eq("cfg.mv_rd_base", cfg.mv_rd_base, addr40(exp_rec ? RegMv0Lo : RegMv1Lo));
    check_eq("cfg.mv_stride", cfg.mv_stride, sw_regs[RegMvStride][15:0]);
    check_eq("cfg.roi_base", cfg.roi_base, addr40(RegRoiLo));
    check_eq("cfg.roi_stride", cfg.roi_stride, sw_regs[RegRoiStride][15:0]);
    check_eq("cfg.ring_base", cfg.ring_base, addr40(RegRingLo));
    check_eq("cfg.ring_size", cfg.ring_size, {sw_regs[RegRingSize][31:4], 4'd0});
    check_eq("cfg.ring_restart", cfg.ring_restart, exp_ring_restart);

    // Advance the model
    sm.first = 0;
    sm.force_idr = 0;
    sm.err_idr = 0;
    sm.poc = exp_poc;
    sm.rec_next = !sm.rec_next;
    sm.frame_num++;
    sm.ps_fields = ps_fields;
    sm.ring = ring;
    if (exp_idr || exp_refresh + refresh_width >= cols) begin
      sm.refresh_next = 0;
    end else begin
      sm.refresh_next = exp_refresh + refresh_width;
    end
  endtask

  // Pipeline scoreboard: token order, banks, credits, done rules, slot length
  ctu_token_t  prev_tokens          [5];
  int          exp_x;
  int          exp_y;
  int          exp_idx;
  int          bank_src;
  int          bank_sres;
  int          bank_rec;
  int          bank_syn;
  int          bank_sao;
  int          ctu_cols_now;
  int          ctu_rows_now;
  int unsigned slot_begin;
  int unsigned slot_len_max = 0;
  int unsigned slot_len_now = 0;
  bit          slot_live = 0;
  int unsigned ctus_entered = 0;
  int unsigned bubbles = 0;
  int unsigned pictures_started = 0;
  bit          check_cfg_on = 1;

  task automatic sb_reset();
    for (int s = 0; s < 5; s++) prev_tokens[s] = '0;
    bank_src  = 0;
    bank_sres = 0;
    bank_rec  = 0;
    bank_syn  = 0;
    bank_sao  = 0;
    slot_live = 0;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      sb_reset();
      if (rst_ni && clear) begin
        seq_reset();
      end
    end else begin
      // Stage done rule of the slot that is running
      if (slot_start) done_seen = '0;
      if (slot_live && !slot_start) begin
        bit all_done;
        all_done = 1;
        for (int u = 0; u < 7; u++) begin
          if (tokens[stage_of(u)].valid && !(done_seen[u] || done[u])) all_done = 0;
          if (!tokens[stage_of(u)].valid && done[u]) fail("done from a stage without a token");
        end
        done_seen |= done;
        if (all_done) begin
          slot_len_now = cyc - slot_begin;
          if (slot_len_now > slot_len_max) slot_len_max = slot_len_now;
          slot_live = 0;
        end
      end

      if (frame_start) begin
        pictures_started++;
        bits_sum = 0;
        if (check_cfg_on) check_cfg();
        exp_x = 0;
        exp_y = 0;
        exp_idx = 0;
        ctu_cols_now = cfg.ctu_cols;
        ctu_rows_now = cfg.ctu_rows;
        row_sync_at_start = ctrl_row_sync;
      end

      if (slot_start) begin
        if (slot_live) fail("slot started before every stage was done");
        for (int s = 1; s < 5; s++) begin
          if (tokens[s] !== prev_tokens[s-1]) begin
            fail($sformatf("stage %0d token is not the previous stage %0d token", s, s - 1));
          end
        end
        if (tokens[0].valid) begin
          ctus_entered++;
          check_eq("token x", tokens[0].ctu_x, exp_x);
          check_eq("token y", tokens[0].ctu_y, exp_y);
          check_eq("token idx", tokens[0].ctu_idx, exp_idx);
          check_eq("token row_first", tokens[0].row_first, exp_x == 0);
          check_eq("token row_last", tokens[0].row_last, exp_x == ctu_cols_now - 1);
          check_eq("token frame_first", tokens[0].frame_first, exp_idx == 0);
          check_eq("token frame_last", tokens[0].frame_last,
                   exp_x == ctu_cols_now - 1 && exp_y == ctu_rows_now - 1);
          check_eq("token src_bank", tokens[0].src_bank, bank_src);
          check_eq("token sres_bank", tokens[0].sres_bank, bank_sres);
          check_eq("token rec_bank", tokens[0].rec_bank, bank_rec);
          check_eq("token syn_bank", tokens[0].syn_bank, bank_syn);
          check_eq("token sao_bank", tokens[0].sao_bank, bank_sao);
          bank_src  = (bank_src + 1) % SrcBanks;
          bank_sres = (bank_sres + 1) % SresBanks;
          bank_rec  = (bank_rec + 1) % RecBanks;
          bank_syn  = (bank_syn + 1) % SynBanks;
          bank_sao  = (bank_sao + 1) % SaoBanks;
          exp_idx++;
          if (exp_x == ctu_cols_now - 1) begin
            exp_x = 0;
            exp_y++;
          end else begin
            exp_x++;
          end
        end else begin
          bubbles++;
        end
        for (int s = 0; s < 5; s++) prev_tokens[s] = tokens[s];
        slot_begin = cyc;
        slot_live  = 1;
      end

      // Outputs stay quiet during the soft reset pulse
      if (clear && (slot_start || frame_start)) fail("slot or frame start during clear");
    end
  end

  // Nothing is accepted or offered during reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (awready || wready || arready || bvalid || rvalid || irq || slot_start ||
          frame_start || clear) begin
        fail("an output is active during reset");
      end
    end
  end

  // Register helpers keeping the shadow copy

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    axil_write(addr, data, 4'hF, $urandom_range(0, 2));
    sw_regs[addr] = (addr inside {AlignedRegs}) ? {data[31:4], 4'd0} : data;
  endtask

  task automatic shadow_defaults();
    sw_regs[RegPicSize] = 32'h0438_0780;
    sw_regs[RegConfWin] = 0;
    sw_regs[RegFormat] = 0;
    sw_regs[RegQp] = 32'h0033_0020;
    sw_regs[RegRcMode] = 0;
    sw_regs[RegRcFrameBits] = 0;
    sw_regs[RegRcCtuBits] = 0;
    sw_regs[RegRcPeakBits] = 0;
    sw_regs[RegGop] = 0;
    sw_regs[RegCoding] = 0;
    foreach (AddrRegs[i]) sw_regs[AddrRegs[i]] = 0;
  endtask

  task automatic program_picture(input int width, input int height);
    reg_write(RegPicSize, {5'd0, 11'(height), 5'd0, 11'(width)});
    reg_write(RegConfWin, {8'd0, 8'(8 - (height % 8 == 0 ? 8 : height % 8)), 16'd0});
    reg_write(RegFormat, $urandom_range(0, 1));
    reg_write(RegQp, {9'd0, 7'd45, 1'b0, 7'd10, 1'b0, 7'($urandom_range(10, 45))});
    reg_write(RegRcMode, $urandom & 32'h0000_0333);
    reg_write(RegRcFrameBits, $urandom);
    reg_write(RegRcCtuBits, $urandom & 32'h00FF_FFFF);
    reg_write(RegRcPeakBits, $urandom);
    reg_write(RegCoding, $urandom & 32'h3F);
    reg_write(RegSrcYLo, $urandom);
    reg_write(RegSrcYHi, $urandom & 32'hFF);
    reg_write(RegSrcCLo, $urandom & ~32'hF);
    reg_write(RegSrcCHi, $urandom & 32'hFF);
    reg_write(RegSrcStride, 2048);
    reg_write(RegRec0YLo, 32'h1000_0000);
    reg_write(RegRec0YHi, 32'h01);
    reg_write(RegRec0CLo, 32'h1100_0000);
    reg_write(RegRec0CHi, 32'h01);
    reg_write(RegRec1YLo, 32'h2000_0000);
    reg_write(RegRec1YHi, 32'h02);
    reg_write(RegRec1CLo, 32'h2100_0000);
    reg_write(RegRec1CHi, 32'h02);
    reg_write(RegRecStride, 4096);
    reg_write(RegMv0Lo, 32'h3000_0000);
    reg_write(RegMv0Hi, $urandom & 32'hFF);
    reg_write(RegMv1Hi, $urandom & 32'hFF);
    reg_write(RegRoiHi, $urandom & 32'hFF);
    reg_write(RegRingHi, $urandom & 32'hFF);
    reg_write(RegMv1Lo, 32'h3100_0000);
    reg_write(RegMvStride, 1024 + 7);
    reg_write(RegRoiLo, 32'h4000_0000);
    reg_write(RegRoiStride, 64);
    reg_write(RegRingLo, 32'h5000_0000);
    reg_write(RegRingSize, 32'h0010_0000);
  endtask

  // Wait for FRAME_DONE on irq_o (only that interrupt enabled) and clear it
  task automatic wait_frame_done(input int unsigned timeout = 2_000_000);
    int unsigned start;
    start = cyc;
    while (!irq) begin
      @(negedge clk_i);
      if (cyc - start > timeout) begin
        fail("timeout waiting for a picture to drain");
        return;
      end
    end
    axil_write(RegIrqStatus, 32'h1);
  endtask

  task automatic doorbell(input bit force_idr = 0);
    if (force_idr) sm.force_idr = 1;
    axil_write(RegCmd, {30'd0, force_idr, 1'b1});
  endtask

  // One picture of one source frame with both its rows
  task automatic one_picture();
    doorbell();
    src_pulse(1, 0);
    src_rows(2, 0);
    wait_frame_done();
  endtask

  task automatic hard_reset(input bit pulse_sources);
    @(negedge clk_i);
    rst_ni  = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    repeat (6) begin
      @(negedge clk_i);
      if (pulse_sources) begin
        src_frame_start = $urandom_range(0, 1);
        src_row_ready   = $urandom_range(0, 1);
      end
    end
    src_frame_start = 1'b0;
    src_row_ready   = 1'b0;
    seq_reset();
    shadow_defaults();
    @(posedge clk_i);
    #0.1;
    rst_ni = 1'b1;
  endtask

  task automatic fresh(input bit row_sync, input int width, input int height);
    hard_reset(1);
    axil_write(RegIrqEnable, 32'h1);
    program_picture(width, height);
    axil_write(RegCtrl, row_sync ? 32'h3 : 32'h1);
    ctrl_row_sync = row_sync;
  endtask

  function automatic void step(input string name);
    $display("[%0d] %s", cyc, name);
  endfunction

  // Full drain of the pipeline with fixed stub delays, used by directed cases
  task automatic settle(input int cycles = 200);
    repeat (cycles) @(negedge clk_i);
  endtask

  logic [31:0] value;

  // Test sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int u = 0; u < 7; u++) stage_manual[u] = 0;
    shadow_defaults();
    seq_reset();
    sb_reset();

    // Access in the first cycle after reset
    step("Access in the first cycle after reset");
    hard_reset(1);
    fork
      axil_write(RegIrqEnable, 32'h1, 4'hF, 0);
      begin
        logic [31:0] id;
        axil_read(RegId, id);
        check_eq("ID in the first cycle after reset", id, IdValue);
      end
    join
    expect_reg(RegIrqEnable, 32'h1);

    // Reset values and the map
    step("Reset values and the map");
    expect_reg(RegVersion, VersionValue);
    expect_reg(RegCtrl, 0);
    expect_reg(RegCmd, 0);
    expect_reg(RegStatus, 0);
    expect_reg(RegIrqStatus, 0);
    expect_reg(RegErrStatus, 0);
    expect_reg(RegFrameCount, 0);
    expect_reg(RegLastFrameBits, 0);
    expect_reg(RegMaxSlot, 0);
    expect_reg(RegPoc, 0);
    expect_reg(RegRowStatus, 0);
    expect_reg(RegPicSize, 32'h0438_0780);
    expect_reg(RegQp, 32'h0033_0020);
    expect_reg(RegRingWrPtr, 32'h0000_0120);
    foreach (sw_regs[a]) begin
      if (a != RegPicSize && a != RegQp) expect_reg(a, 0);
    end
    axil_read(12'h034, value, AxiRespSlvErr);
    check_eq("unmapped read data", value, 0);
    axil_read(12'hFFC, value, AxiRespSlvErr);
    axil_write(12'h038, 32'h1234, 4'hF, 1, AxiRespSlvErr);
    axil_write(12'h200, 32'h1234, 4'hF, 2, AxiRespSlvErr);
    axil_write(RegId, 32'h0, 4'hF, 0);
    expect_reg(RegId, IdValue);

    // Byte strobes and channel order
    step("Byte strobes and channel order");
    axil_write(RegRcFrameBits, 32'h1122_3344, 4'hF, 1);
    axil_write(RegRcFrameBits, 32'hAABB_CCDD, 4'b0101, 2);
    expect_reg(RegRcFrameBits, 32'h11BB_33DD);
    axil_write(RegSrcYHi, 32'hFFFF_FFFF, 4'hF, 0);
    expect_reg(RegSrcYHi, 32'h0000_00FF);
    axil_write(RegRingSize, 32'h0000_1237, 4'hF, 0);
    expect_reg(RegRingSize, 32'h0000_1230);
    axil_write(RegRingRdPtr, 32'h0000_0040, 4'hF, 1);
    expect_reg(RegRingRdPtr, 32'h40);
    check_eq("ring_rdptr_o", ring_rdptr, 32'h40);
    for (int i = 0; i < 40; i++) begin
      logic [31:0] pattern;
      pattern = $urandom;
      axil_write(RegRoiStride, pattern, 4'hF, $urandom_range(0, 2));
      expect_reg(RegRoiStride, {16'd0, pattern[15:4], 4'd0});
    end

    // Bits 3:0 of bases and strides read as zero
    step("Bits 3:0 of bases and strides read as zero");
    foreach (AlignedRegs[i]) begin
      logic [31:0] pattern;
      pattern = $urandom | 32'hF;
      axil_write(AlignedRegs[i], pattern, 4'hF, $urandom_range(0, 2));
      expect_reg(AlignedRegs[i], (AlignedRegs[i] inside {RegSrcStride, RegRecStride, RegMvStride,
                                                         RegRoiStride}) ?
                 {16'd0, pattern[15:4], 4'd0} : {pattern[31:4], 4'd0});
    end
    shadow_defaults();
    hard_reset(0);

    // First picture: row sync off, small picture, shadow values land in cfg
    step("First picture: row sync off, small picture, shadow values land in cfg");
    axil_write(RegIrqEnable, 32'h1);
    program_picture(72, 40);
    reg_write(RegGop, {10'd0, 6'd1, 16'd0});
    axil_write(RegCtrl, 32'h1);
    ctrl_row_sync = 0;
    doorbell();
    // A shadow write during the picture must not reach cfg until the next one
    step("A shadow write during the picture must not reach cfg until the next one");
    reg_write(RegGop, {10'd0, 6'd2, 16'd4});
    wait_frame_done();
    check_eq("pictures started", pictures_started, 1);
    expect_reg(RegFrameCount, 1);
    expect_reg(RegLastFrameBits, 32'(bits_sum));
    bits_sum = 0;
    expect_reg(RegPoc, 32'h0001_0000);
    expect_reg(RegMaxSlot, slot_len_max);

    // Picture size outside the legal range is clamped to 1920 by 8
    step("Picture size clamped");
    reg_write(RegPicSize, {5'd0, 11'd5, 5'd0, 11'd2047});
    doorbell();
    wait_frame_done();

    // IDR period, refresh band, POC and buffer alternation over several pictures
    step("IDR period, refresh band, POC and buffer alternation over several pictures");
    program_picture(200, 64);
    for (int p = 0; p < 9; p++) begin
      if (p == 5) reg_write(RegGop, {10'd0, 6'd3, 16'd0});
      doorbell(p == 7);
      wait_frame_done();
      expect_reg(RegPoc, {14'd0, exp_rec, exp_idr, 16'(exp_poc)});
      expect_reg(RegLastFrameBits, 32'(bits_sum));
      bits_sum = 0;
    end
    expect_reg(RegFrameCount, 11);

    // Longest slot, then cleared by a write
    step("Longest slot, then cleared by a write");
    expect_reg(RegMaxSlot, slot_len_max);
    axil_write(RegMaxSlot, 32'h0);
    slot_len_max = 0;
    expect_reg(RegMaxSlot, 0);
    max_delay = 300;
    doorbell();
    wait_frame_done();
    expect_reg(RegMaxSlot, slot_len_max);
    max_delay = MaxDelay;

    // Error response forces IDR on the next picture
    step("Error response forces IDR on the next picture");
    @(negedge clk_i);
    rd_err = 1'b1;
    @(negedge clk_i);
    rd_err = 1'b0;
    sm.err_idr = 1;
    expect_reg(RegErrStatus, 32'h1);
    expect_reg(RegIrqStatus, 32'h4, 32'h4);
    doorbell();
    wait_frame_done();
    check_eq("IDR after an error", exp_idr, 1);
    axil_write(RegErrStatus, 32'hF);
    axil_write(RegIrqStatus, 32'h7);
    expect_reg(RegErrStatus, 0);

    // Stream ring write error has its own bit and also forces IDR
    step("Stream ring write error has its own bit and also forces IDR");
    doorbell();
    wait_frame_done();
    check_eq("P picture before the ring error", exp_idr, 0);
    @(negedge clk_i);
    ring_err = 1'b1;
    @(negedge clk_i);
    ring_err = 1'b0;
    sm.err_idr = 1;
    expect_reg(RegErrStatus, 32'h10);
    expect_reg(RegIrqStatus, 32'h4, 32'h4);
    axil_write(RegErrStatus, 32'hF);
    expect_reg(RegErrStatus, 32'h10);
    doorbell();
    wait_frame_done();
    check_eq("IDR after a ring error", exp_idr, 1);
    axil_write(RegErrStatus, 32'h10);
    axil_write(RegIrqStatus, 32'h7);
    expect_reg(RegErrStatus, 0);

    // Interrupt mask: row done only
    step("Interrupt mask: row done only");
    irq_means_done = 0;
    axil_write(RegIrqEnable, 32'h2);
    doorbell();
    while (!irq) @(negedge clk_i);
    expect_reg(RegIrqStatus, 32'h2, 32'h2);
    axil_write(RegIrqStatus, 32'h2);
    axil_write(RegIrqEnable, 32'h1);
    wait_frame_done();
    axil_write(RegIrqStatus, 32'h7);

    // W1C in the same cycle as a new event keeps the bit
    step("W1C in the same cycle as a new event keeps the bit");
    axil_write(RegIrqEnable, 32'h0);
    @(negedge clk_i);
    manual_row_done = 1'b1;
    @(negedge clk_i);
    manual_row_done = 1'b0;
    expect_reg(RegIrqStatus, 32'h2, 32'h2);
    axil_write_aligned(RegIrqStatus, 32'h2);
    manual_row_done = 1'b1;
    @(negedge clk_i);
    manual_row_done = 1'b0;
    settle(4);
    expect_reg(RegIrqStatus, 32'h2, 32'h2);
    axil_write_aligned(RegErrStatus, 32'h1);
    wr_err = 1'b1;
    @(negedge clk_i);
    wr_err = 1'b0;
    settle(4);
    expect_reg(RegErrStatus, 32'h2);
    axil_write(RegErrStatus, 32'hF);
    axil_write(RegIrqStatus, 32'h7);
    sm.err_idr = 1;
    axil_write(RegIrqEnable, 32'h1);
    irq_means_done = 1;

    // Ring read pointer goes straight to the output, write pointer reads back
    step("Ring read pointer goes straight to the output, write pointer reads back");
    axil_write(RegRingRdPtr, 32'h0000_1000);
    check_eq("ring_rdptr_o", ring_rdptr, 32'h1000);
    ring_wrptr = 32'h0000_2340;
    expect_reg(RegRingWrPtr, 32'h0000_2340);

    // 1080-line picture with row credits: 34 pulses including the partial row,
    step("1080-line picture with row credits: 34 pulses including the partial row,");
    // slower than the rows are coded, so bubbles enter
    fresh(1, 1920, 1080);
    doorbell();
    expect_reg(RegStatus, 32'h2, 32'h3);
    src_pulse(1, 0);
    fork
      src_rows(34, 1500);
    join_none
    wait_frame_done(4_000_000);
    expect_reg(RegRowStatus, {10'd0, 6'd0, 2'd0, 6'd34, 2'd0, 6'd34});
    expect_reg(RegStatus, {8'd0, 8'd1, 8'd1, 8'd0}, 32'h00FF_FF0F);
    check_eq("bubbles seen with slow rows", bubbles > 0, 1);

    // Early rows of the next frame arrive while a picture is still running
    step("Early rows of the next frame arrive while a picture is still running");
    fresh(1, 320, 96);
    src_pulse(1, 0);
    src_rows(3, 2);
    doorbell();
    src_pulse(1, 0);
    src_rows(2, 4);
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd1, 8'd2, 4'd0, 2'd1, 2'd0}, 32'h00FF_FF0F);
    doorbell();
    settle(200);
    expect_reg(RegRowStatus, 32'h0002_0000, 32'h003F_0000);
    src_rows(1, 0);
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd2, 8'd2, 8'd0}, 32'h00FF_FF0F);

    // Dropped source frame: a third start while two are open drops the oldest
    step("Dropped source frame: a third start while two are open drops the oldest");
    fresh(1, 320, 96);
    src_pulse(1, 0);
    src_rows(3, 0);
    src_pulse(1, 0);
    src_rows(1, 0);
    src_pulse(1, 0);
    expect_reg(RegErrStatus, 32'h4);
    expect_reg(RegStatus, {8'd0, 8'd0, 8'd3, 4'd0, 2'd2, 2'd0}, 32'h00FF_FF0F);
    doorbell();
    settle(50);
    expect_reg(RegRowStatus, 32'h0000_0000, 32'h003F_0000);
    src_rows(3, 0);
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd3, 8'd3, 8'd0}, 32'h00FF_FF0F);

    // Stale credits: two frames collect all their credits while software is
    step("Stale credits: two frames collect all their credits while software is");
    // away, then the doorbell binds the newer one at once
    fresh(1, 320, 96);
    src_rows(2, 0);
    src_pulse(1, 0);
    src_rows(3, 1);
    src_pulse(1, 0);
    src_rows(3, 1);
    expect_reg(RegErrStatus, 32'h0);
    doorbell();
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd2, 8'd2, 8'd0}, 32'h00FF_FF0F);
    expect_reg(RegErrStatus, 32'h0);

    // Row pulse in the same cycle as a frame start
    step("Row pulse in the same cycle as a frame start");
    fresh(1, 320, 32);
    src_pulse(1, 1);
    doorbell();
    settle(20);
    expect_reg(RegRowStatus, 32'h0000_0000, 32'h003F_0000);
    expect_reg(RegStatus, 32'h1, 32'h3);
    src_pulse(1, 1);
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd1, 8'd2, 4'd0, 2'd1, 2'd0}, 32'h00FF_FF0F);

    // Picture start and source frame start in one cycle bind the older frame
    step("Picture start and source frame start in one cycle bind the older frame");
    src_rows(1, 0);
    axil_write(RegCtrl, 32'h2);
    doorbell();
    axil_write_aligned(RegCtrl, 32'h3);
    @(negedge clk_i);
    src_frame_start = 1'b1;
    @(negedge clk_i);
    src_frame_start = 1'b0;
    check_eq("picture started with the frame start", frame_start, 1);
    wait_frame_done();
    expect_reg(RegStatus, {8'd0, 8'd2, 8'd3, 4'd0, 2'd1, 2'd0}, 32'h00FF_FF0F);

    // Doorbell at the edge at which a picture starts stays pending
    step("Doorbell at the edge at which a picture starts stays pending");
    src_rows(1, 0);
    doorbell();
    wait_frame_done();
    doorbell();
    axil_write_aligned(RegCmd, 32'h1, 1);
    @(negedge clk_i);
    check_eq("doorbell at start: picture started", frame_start, 1);
    expect_reg(RegStatus, 32'h3, 32'h3);
    expect_reg(RegErrStatus, 32'h0);
    src_rows(1, 0);
    wait_frame_done();
    src_pulse(1, 0);
    src_rows(1, 0);
    wait_frame_done();
    expect_reg(RegStatus, 32'h0, 32'h3);

    // Shadow write at the edge at which a picture starts goes to the next one
    step("Shadow write at the edge at which a picture starts goes to the next one");
    doorbell();
    axil_write_aligned(RegPicSize, 32'h0040_0100, 1);
    @(negedge clk_i);
    check_eq("shadow at start: picture started", frame_start, 1);
    check_eq("shadow at start: old width", cfg.width, 320);
    @(negedge clk_i);
    sw_regs[RegPicSize] = 32'h0040_0100;
    src_rows(1, 0);
    wait_frame_done();

    // FORCE_IDR at the start edge applies to the following picture. The new
    // picture size makes the next picture IDR, so one picture goes first.
    step("FORCE_IDR at the start edge applies to the following picture");
    one_picture();
    doorbell();
    axil_write_aligned(RegCmd, 32'h2, 1);
    @(negedge clk_i);
    check_eq("force at start: picture started", frame_start, 1);
    check_eq("force at start: this picture is P", cfg.idr, 0);
    @(negedge clk_i);
    sm.force_idr = 1;
    src_rows(2, 0);
    wait_frame_done();
    one_picture();
    check_eq("forced IDR on the following picture", exp_idr, 1);

    // Ring restart at the start edge wins over a RING_RDPTR write
    step("Ring restart at the start edge wins over a RING_RDPTR write");
    axil_write(RegRingRdPtr, 32'h40);
    reg_write(RegRingSize, 32'h0000_2000);
    doorbell();
    axil_write_aligned(RegRingRdPtr, 32'h80, 1);
    @(negedge clk_i);
    check_eq("restart at start: picture started", frame_start, 1);
    check_eq("restart at start: ring_restart", cfg.ring_restart, 1);
    check_eq("restart at start: ring_rdptr_o", ring_rdptr, 0);
    src_rows(2, 0);
    wait_frame_done();
    axil_write(RegRingRdPtr, 32'h30);
    one_picture();
    check_eq("same ring: no restart", cfg.ring_restart, 0);
    check_eq("same ring: ring_rdptr_o kept", ring_rdptr, 32'h30);

    // A parameter-set field changed before a P picture makes it IDR
    step("A parameter-set field changed before a P picture makes it IDR");
    reg_write(RegRcMode, (sw_regs[RegRcMode] & ~32'h300) | 32'h200);
    one_picture();
    one_picture();
    check_eq("no change: P picture", cfg.idr, 0);
    reg_write(RegCoding, sw_regs[RegCoding] ^ 32'h8);
    one_picture();
    check_eq("TMVP_EN changed: IDR picture", cfg.idr, 1);
    reg_write(RegRcMode, sw_regs[RegRcMode] | 32'h300);
    reg_write(RegPicSize, sw_regs[RegPicSize] | 32'h1);
    one_picture();
    check_eq("same active values: P picture", cfg.idr, 0);
    reg_write(RegConfWin, sw_regs[RegConfWin] ^ 32'h2);
    one_picture();
    check_eq("CONF_WIN changed: IDR picture", cfg.idr, 1);
    reg_write(RegPicSize, 32'h0040_0100);

    // Two doorbells before a picture starts merge, with the doorbell error
    step("Two doorbells before a picture starts merge, with the doorbell error");
    doorbell();
    doorbell();
    expect_reg(RegErrStatus, 32'h8);
    src_pulse(1, 0);
    src_rows(2, 0);
    wait_frame_done();
    settle(50);
    expect_reg(RegStatus, 32'h0, 32'h3);
    axil_write(RegErrStatus, 32'hF);
    axil_write(RegIrqStatus, 32'h7);

    // Error response at the edge at which a picture starts forces the next one
    step("Error response at the edge at which a picture starts");
    doorbell();
    @(negedge clk_i);
    src_frame_start = 1'b1;
    @(negedge clk_i);
    src_frame_start = 1'b0;
    rd_err = 1'b1;
    @(negedge clk_i);
    rd_err = 1'b0;
    check_eq("error at start: picture started", frame_start, 1);
    check_eq("error at start: this picture is P", cfg.idr, 0);
    @(negedge clk_i);
    sm.err_idr = 1;
    src_rows(2, 0);
    wait_frame_done();
    one_picture();
    check_eq("IDR after an error at the start edge", exp_idr, 1);
    axil_write(RegErrStatus, 32'hF);
    axil_write(RegIrqStatus, 32'h7);

    // MAX_SLOT write at the edge at which a slot length is recorded
    step("MAX_SLOT write at the edge at which a slot length is recorded");
    stage_manual[0] = 1;
    axil_write(RegMaxSlot, 32'h0);
    doorbell();
    src_pulse(1, 0);
    src_rows(2, 0);
    while (!tokens[0].valid) @(negedge clk_i);
    settle(30);
    axil_write_aligned(RegMaxSlot, 32'h0);
    manual_done[0] = 1'b1;
    @(negedge clk_i);
    manual_done[0] = 1'b0;
    settle(2);
    expect_reg(RegMaxSlot, 0);
    slot_len_max = 0;
    stage_manual[0] = 0;
    settle(MaxDelay + 5);
    manual_done[0] = 1'b1;
    @(negedge clk_i);
    manual_done[0] = 1'b0;
    wait_frame_done();
    expect_reg(RegMaxSlot, slot_len_max);

    // Soft reset in mid-picture, with START in the same write
    step("Soft reset in mid-picture, with START in the same write");
    doorbell();
    src_pulse(1, 0);
    src_rows(1, 0);
    settle(30);
    expect_reg(RegStatus, 32'h1, 32'h3);
    axil_write(RegCmd, 32'h5);
    settle(2);
    expect_reg(RegStatus, 32'h0, 32'h0000_FF0F);
    expect_reg(RegRingRdPtr, 32'h0);
    check_eq("tokens after soft reset", tokens, 0);
    expect_reg(RegIrqEnable, 32'h1);
    expect_reg(RegPicSize, 32'h0040_0100);
    src_rows(3, 0);
    expect_reg(RegStatus, 32'h0, 32'h0000_FF0F);
    one_picture();
    check_eq("IDR after soft reset", exp_idr, 1);
    expect_reg(RegPoc, 32'h0001_0000);

    // Soft reset with a doorbell pending and source pulses in the clear cycle
    step("Soft reset with a doorbell pending and source pulses in the clear cycle");
    axil_write(RegCtrl, 32'h2);
    doorbell();
    fork
      axil_write(RegCmd, 32'h4);
      begin
        while (!clear) @(negedge clk_i);
        src_frame_start = 1'b1;
        src_row_ready   = 1'b1;
        @(negedge clk_i);
        src_frame_start = 1'b0;
        src_row_ready = 1'b0;

        // Read presented in the first cycle after the clear pulse
        araddr = RegCtrl;
        arvalid = 1'b1;
        while (!arready) @(negedge clk_i);
        @(negedge clk_i);
        arvalid = 1'b0;
        rready  = 1'b1;
        while (!rvalid) @(negedge clk_i);
        check_eq("CTRL read in the first cycle after the soft reset", rdata, 32'h2);
        @(negedge clk_i);
        rready = 1'b0;
      end
    join
    expect_reg(RegStatus, 32'h0, 32'h0000_FF0F);
    axil_write(RegCtrl, 32'h3);
    settle(20);
    expect_reg(RegStatus, 32'h0, 32'h3);

    // Random pictures: random sizes, credits, stub delays and GOP settings
    step("Random pictures: random sizes, credits, stub delays and GOP settings");
    for (int p = 0; p < 12; p++) begin
      int rows;
      rows = $urandom_range(1, 4);
      program_picture(32 * $urandom_range(1, 8) - 8 * $urandom_range(0, 3), 32 * rows);
      reg_write(RegGop, {10'd0, 6'($urandom_range(0, 3)), 16'($urandom_range(0, 4))});
      doorbell($urandom_range(0, 3) == 0);
      src_pulse(1, 0);
      src_rows(rows, $urandom_range(0, 200));
      wait_frame_done();
      expect_reg(RegLastFrameBits, 32'(bits_sum));
      bits_sum = 0;
    end
    expect_reg(RegMaxSlot, slot_len_max);

    // Hard reset in mid-picture with pulses during it, then an access at once
    step("Hard reset in mid-picture with pulses during it, then an access at once");
    doorbell();
    src_pulse(1, 0);
    src_rows(1, 0);
    settle(20);
    hard_reset(1);
    fork
      axil_write(RegCtrl, 32'h3, 4'hF, 0);
      axil_read(RegStatus, value);
    join
    check_eq("STATUS after reset", value, 0);
    ctrl_row_sync = 1;
    src_rows(2, 0);
    expect_reg(RegStatus, 32'h0, 32'h0000_FF0F);
    axil_write(RegIrqEnable, 32'h1);
    program_picture(64, 64);
    one_picture();
    check_eq("IDR after hard reset", exp_idr, 1);

    settle(20);
    check_eq("credit model saw overruns", model_overruns > 0, 1);
    $display("ctl: %0d pictures, %0d CTUs, %0d bubbles, longest slot %0d", pictures_started,
             ctus_entered, bubbles, slot_len_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(20_000_000);
    $error("watchdog expired");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
