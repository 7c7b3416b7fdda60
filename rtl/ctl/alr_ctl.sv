// Control unit: register file behind an AXI4-Lite slave, picture sequencing and
// the CTU slot scheduler. A doorbell starts a picture once the previous one
// has drained, copying the shadow registers with the derived IDR, POC, buffer
// and refresh values into cfg_o. Row credits from the source pacing inputs
// gate which CTUs may enter the pipeline, and status and interrupts follow
// the drain, row and error events.
`include "alr_assert.svh"

module alr_ctl
  import alr_pkg::*;
  import alr_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register slave
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // Source pacing and interrupt
    input  logic src_frame_start_i,
    input  logic src_row_ready_i,
    output logic irq_o,

    // Pipeline control
    output logic       clear_o,
    output frame_cfg_t cfg_o,
    output logic       frame_start_o,
    output logic       slot_start_o,
    output token_vec_t tokens_o,
    input  logic       fetch_done_i,
    input  logic       ime_done_i,
    input  logic       intra_done_i,
    input  logic       rc_done_i,
    input  logic       md_done_i,
    input  logic       lf_done_i,
    input  logic       cabac_done_i,

    // Memory and output status
    input  logic             wr_idle_i,
    input  logic             rd_err_i,
    input  logic             wr_err_i,
    input  logic             ring_err_i,
    input  logic             out_idle_i,
    input  logic             row_done_i,
    input  logic             ctu_bits_valid_i,
    input  ctu_bits_t        ctu_bits_i,
    output logic      [31:0] ring_rdptr_o,
    input  logic      [31:0] ring_wrptr_i
);

  // Reset release
  logic rst_n;

  alr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register slave front end
  logic                 reg_wr;
  logic [AxilAddrW-1:0] reg_wr_addr;
  logic [AxilDataW-1:0] reg_wr_data;
  logic [          3:0] reg_wr_strb;
  logic                 reg_wr_err;
  logic [AxilAddrW-1:0] reg_rd_addr;
  logic [AxilDataW-1:0] reg_rd_data;
  logic                 reg_rd_err;

  alr_ctl_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .reg_wr_o        (reg_wr),
      .reg_wr_addr_o   (reg_wr_addr),
      .reg_wr_data_o   (reg_wr_data),
      .reg_wr_strb_o   (reg_wr_strb),
      .reg_wr_err_i    (reg_wr_err),
      .reg_rd_addr_o   (reg_rd_addr),
      .reg_rd_data_i   (reg_rd_data),
      .reg_rd_err_i    (reg_rd_err)
  );

  // Register state
  logic       [          1:0] ctrl_q;
  logic       [   NumIrq-1:0] irq_status_q;
  logic       [   NumIrq-1:0] irq_enable_q;
  logic       [   NumErr-1:0] err_status_q;
  logic       [         31:0] frame_count_q;
  logic       [         31:0] last_bits_q;
  logic       [ SlotLenW-1:0] max_slot_q;
  shadow_t                    shadow_q;
  logic       [         31:0] ring_rdptr_q;
  logic                       irq_q;

  // Sequencing state
  logic                       clear_q;
  logic                       clearing_q;
  logic                       pending_q;
  logic                       force_idr_q;
  logic                       err_idr_q;
  logic                       first_q;
  logic                       busy_q;
  logic                       tail_q;
  logic                       row_sync_q;
  logic       [     PocW-1:0] poc_q;
  logic                       rec_sel_q;
  logic                       rec_next_q;
  logic       [    CtuColW:0] refresh_next_q;
  logic       [FrameCntW-1:0] frame_num_q;
  logic       [         31:0] bits_acc_q;
  logic       [  RowCntW-1:0] rows_done_q;
  logic                       frame_start_q;
  frame_cfg_t                 cfg_q;

  // Scheduler and credit signals
  logic                       can_bind;
  logic       [  RowCntW-1:0] bound_rows;
  logic       [  SrcSeqW-1:0] src_seq;
  logic       [  SrcSeqW-1:0] bound_seq;
  logic       [          1:0] src_open;
  logic                       overrun;
  logic                       tail_done;
  logic                       slot_len_valid;
  logic       [ SlotLenW-1:0] slot_len;
  logic       [  CtuRowW-1:0] next_row;
  logic       [  RowCntW-1:0] rows_ready;

  // Register read
  function automatic logic [31:0] hi_word(input logic [AxiAddrW-33:0] addr_hi);
    return 32'(addr_hi);
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  logic [31:0] status_word;
  logic [31:0] poc_word;
  logic [31:0] row_word;

  assign status_word = {8'd0, bound_seq, src_seq, 3'd0, clearing_q, src_open, pending_q, busy_q};
  assign poc_word = {14'd0, rec_sel_q, cfg_q.idr, cfg_q.poc};
  assign row_word = {10'd0, rows_ready, 2'd0, RowCntW'(next_row), 2'd0, rows_done_q};

  // The ring writer sees a restart one cycle after the start edge, so the
  // register reads 0 in that cycle to return to 0 at the edge itself.
  logic [31:0] ring_wrptr_view;

  assign ring_wrptr_view = (frame_start_q && cfg_q.ring_restart) ? 32'd0 : ring_wrptr_i;

  // Register view, one word per address of the map
  localparam int unsigned NumWords = 128;
  localparam int unsigned WordW = AxilAddrW - 2;
  localparam int unsigned ViewW = $clog2(NumWords);

  logic [NumWords-1:0][31:0] reg_view;
  logic [NumWords-1:0]       reg_mapped;

  always_comb begin
    for (int w = 0; w < NumWords; w++) begin
      reg_view[w]   = '0;
      reg_mapped[w] = 1'b1;
      case (AxilAddrW'(4 * w))
        RegId: reg_view[w] = IdValue;
        RegVersion: reg_view[w] = VersionValue;
        RegCtrl: reg_view[w] = {30'd0, ctrl_q};
        RegCmd: reg_view[w] = '0;
        RegStatus: reg_view[w] = status_word;
        RegIrqStatus: reg_view[w] = {29'd0, irq_status_q};
        RegIrqEnable: reg_view[w] = {29'd0, irq_enable_q};
        RegErrStatus: reg_view[w] = {27'd0, err_status_q};
        RegFrameCount: reg_view[w] = frame_count_q;
        RegLastFrameBits: reg_view[w] = last_bits_q;
        RegMaxSlot: reg_view[w] = {8'd0, max_slot_q};
        RegPoc: reg_view[w] = poc_word;
        RegRowStatus: reg_view[w] = row_word;
        RegPicSize: reg_view[w] = {5'd0, shadow_q.height, 5'd0, shadow_q.width};
        RegConfWin: reg_view[w] = {8'd0, shadow_q.conf_bottom, 8'd0, shadow_q.conf_right};
        RegFormat: reg_view[w] = {31'd0, shadow_q.p010};
        RegQp: reg_view[w] = {9'd0, shadow_q.qp_max, 1'b0, shadow_q.qp_min, 1'b0, shadow_q.qp_init};
        RegRcMode:
        reg_view[w] = {
          22'd0, shadow_q.qg_depth, 2'd0, shadow_q.roi_en, shadow_q.aq_en, 2'd0, shadow_q.rc_mode
        };
        RegRcFrameBits: reg_view[w] = shadow_q.rc_frame_bits;
        RegRcCtuBits: reg_view[w] = {8'd0, shadow_q.rc_ctu_bits};
        RegRcPeakBits: reg_view[w] = shadow_q.rc_peak_bits;
        RegGop: reg_view[w] = {10'd0, shadow_q.refresh_width, shadow_q.idr_period};
        RegCoding: reg_view[w] = {26'd0, shadow_q.coding};
        RegSrcYLo: reg_view[w] = shadow_q.src_y[31:0];
        RegSrcYHi: reg_view[w] = hi_word(shadow_q.src_y[AxiAddrW-1:32]);
        RegSrcCLo: reg_view[w] = shadow_q.src_c[31:0];
        RegSrcCHi: reg_view[w] = hi_word(shadow_q.src_c[AxiAddrW-1:32]);
        RegSrcStride: reg_view[w] = {16'd0, shadow_q.src_stride};
        RegRec0YLo: reg_view[w] = shadow_q.rec0_y[31:0];
        RegRec0YHi: reg_view[w] = hi_word(shadow_q.rec0_y[AxiAddrW-1:32]);
        RegRec0CLo: reg_view[w] = shadow_q.rec0_c[31:0];
        RegRec0CHi: reg_view[w] = hi_word(shadow_q.rec0_c[AxiAddrW-1:32]);
        RegRec1YLo: reg_view[w] = shadow_q.rec1_y[31:0];
        RegRec1YHi: reg_view[w] = hi_word(shadow_q.rec1_y[AxiAddrW-1:32]);
        RegRec1CLo: reg_view[w] = shadow_q.rec1_c[31:0];
        RegRec1CHi: reg_view[w] = hi_word(shadow_q.rec1_c[AxiAddrW-1:32]);
        RegRecStride: reg_view[w] = {16'd0, shadow_q.rec_stride};
        RegMv0Lo: reg_view[w] = shadow_q.mv0[31:0];
        RegMv0Hi: reg_view[w] = hi_word(shadow_q.mv0[AxiAddrW-1:32]);
        RegMv1Lo: reg_view[w] = shadow_q.mv1[31:0];
        RegMv1Hi: reg_view[w] = hi_word(shadow_q.mv1[AxiAddrW-1:32]);
        RegMvStride: reg_view[w] = {16'd0, shadow_q.mv_stride};
        RegRoiLo: reg_view[w] = shadow_q.roi[31:0];
        RegRoiHi: reg_view[w] = hi_word(shadow_q.roi[AxiAddrW-1:32]);
        RegRoiStride: reg_view[w] = {16'd0, shadow_q.roi_stride};
        RegRingLo: reg_view[w] = shadow_q.ring[31:0];
        RegRingHi: reg_view[w] = hi_word(shadow_q.ring[AxiAddrW-1:32]);
        RegRingSize: reg_view[w] = {shadow_q.ring_size[31:4], 4'd0};
        RegRingRdPtr: reg_view[w] = ring_rdptr_q;
        RegRingWrPtr: reg_view[w] = ring_wrptr_view;
        default: reg_mapped[w] = 1'b0;
      endcase
    end
  end


  function automatic logic [32:0] read_word(input logic [NumWords-1:0][31:0] view,
                                            input logic [NumWords-1:0] mapped,
                                            input logic [WordW-1:0] word);
    if (word[WordW-1:ViewW] != '0 || !mapped[word[ViewW-1:0]]) begin
      return {1'b1, 32'd0};
    end
    return {1'b0, view[word[ViewW-1:0]]};
  endfunction

  logic [31:0] wr_old;
  logic [31:0] wr_mask;
  logic [31:0] wr_new;
  logic [31:0] wr_ones;

  assign {reg_rd_err, reg_rd_data} = read_word(reg_view, reg_mapped, reg_rd_addr[AxilAddrW-1:2]);
  assign {reg_wr_err, wr_old} = read_word(reg_view, reg_mapped, reg_wr_addr[AxilAddrW-1:2]);
  assign wr_mask = strobe_mask(reg_wr_strb);
  assign wr_new = (wr_old & ~wr_mask) | (reg_wr_data & wr_mask);
  assign wr_ones = reg_wr_data & wr_mask;

  // Write decode
  logic [AxilAddrW-1:0] wr_word;
  logic                 cmd_start;
  logic                 cmd_force_idr;
  logic                 soft_reset;
  logic                 max_slot_wr;

  assign wr_word = {reg_wr_addr[AxilAddrW-1:2], 2'b00};
  assign cmd_start = reg_wr && (wr_word == RegCmd) && wr_ones[CmdStartBit];
  assign cmd_force_idr = reg_wr && (wr_word == RegCmd) && wr_ones[CmdForceIdrBit];
  assign soft_reset = reg_wr && (wr_word == RegCmd) && wr_ones[CmdSoftResetBit];
  assign max_slot_wr = reg_wr && (wr_word == RegMaxSlot);

  // Picture start
  logic               pipe_clear;
  logic               start;
  logic               frame_done;
  logic [PicDimW-1:0] act_width;
  logic [PicDimW-1:0] act_height;
  logic [CtuColW-1:0] act_cols;
  logic [CtuRowW-1:0] act_rows;
  logic [   PocW-1:0] poc_as_p;
  logic               idr;
  logic [  CtuColW:0] refresh_col;
  logic [CtuColW+1:0] refresh_end;
  logic [        1:0] act_qg_depth;
  logic               ps_change;
  logic               ring_restart;

  function automatic logic [PicDimW-1:0] clamp_dim(input logic [10:3] value,
                                                   input logic [10:0] max_value);
    logic [10:0] even;
    even = {value, 3'b000};
    if (even < 11'd8) begin
      return 11'd8;
    end else if (even > max_value) begin
      return max_value;
    end
    return even;
  endfunction

  assign pipe_clear = soft_reset || clear_q;
  assign act_width = clamp_dim(shadow_q.width[10:3], 11'(MaxWidth));
  assign act_height = clamp_dim(shadow_q.height[10:3], 11'(MaxHeight));
  assign act_cols = CtuColW'((12'(act_width) + 12'd31) >> CtuLog2);
  assign act_rows = CtuRowW'((12'(act_height) + 12'd31) >> CtuLog2);
  assign poc_as_p = poc_q + 1'b1;
  assign act_qg_depth = (shadow_q.qg_depth == 2'd3) ? 2'd2 : shadow_q.qg_depth;

  // Parameter-set fields against the previous picture
  assign ps_change = (act_width != cfg_q.width) || (act_height != cfg_q.height) ||
                     (shadow_q.conf_right != cfg_q.conf_right) ||
                     (shadow_q.conf_bottom != cfg_q.conf_bottom) ||
                     (shadow_q.p010 != (cfg_q.fmt == FmtP010)) ||
                     (shadow_q.coding[CodingSaoBit] != cfg_q.sao_en) ||
                     (shadow_q.coding[CodingDbkBit] != cfg_q.dbk_en) ||
                     (shadow_q.coding[CodingAmpBit] != cfg_q.amp_en) ||
                     (shadow_q.coding[CodingTmvpBit] != cfg_q.tmvp_en) ||
                     (act_qg_depth != cfg_q.qg_depth);

  assign ring_restart = !first_q && ((shadow_q.ring != cfg_q.ring_base) ||
                                     ({shadow_q.ring_size[31:4], 4'd0} != cfg_q.ring_size));

  assign idr = first_q || force_idr_q || err_idr_q || ps_change ||
               ((shadow_q.idr_period != '0) && (poc_as_p == shadow_q.idr_period));
  assign refresh_col = idr ? '0 : refresh_next_q;
  assign refresh_end = (CtuColW + 2)'(refresh_col) + (CtuColW + 2)'(shadow_q.refresh_width);

  assign start = pending_q && ctrl_q[CtrlEnableBit] && !busy_q && !clearing_q && !pipe_clear &&
                 (!ctrl_q[CtrlRowSyncBit] || can_bind);
  assign frame_done = busy_q && tail_q && wr_idle_i && out_idle_i && !pipe_clear;

  // Active configuration
  frame_cfg_t cfg_new;

  always_comb begin
    cfg_new = '0;
    cfg_new.width = act_width;
    cfg_new.height = act_height;
    cfg_new.ctu_cols = act_cols;
    cfg_new.ctu_rows = act_rows;
    cfg_new.conf_right = shadow_q.conf_right;
    cfg_new.conf_bottom = shadow_q.conf_bottom;
    cfg_new.fmt = shadow_q.p010 ? FmtP010 : FmtNv12;
    cfg_new.bit_depth = shadow_q.p010 ? 4'd10 : 4'd8;
    cfg_new.slice_type = idr ? SliceI : SliceP;
    cfg_new.idr = idr;
    cfg_new.poc = idr ? '0 : poc_as_p;
    cfg_new.frame_num = frame_num_q;
    cfg_new.init_qp = shadow_q.qp_init;
    cfg_new.min_qp = shadow_q.qp_min;
    cfg_new.max_qp = shadow_q.qp_max;
    cfg_new.rc_mode = (shadow_q.rc_mode == 2'd3) ? RcFixed : rc_mode_e'(shadow_q.rc_mode);
    cfg_new.aq_en = shadow_q.aq_en;
    cfg_new.roi_en = shadow_q.roi_en;
    cfg_new.qg_depth = act_qg_depth;
    cfg_new.rc_frame_bits = shadow_q.rc_frame_bits;
    cfg_new.rc_ctu_bits = shadow_q.rc_ctu_bits;
    cfg_new.rc_peak_bits = shadow_q.rc_peak_bits;
    cfg_new.refresh_width = shadow_q.refresh_width;
    cfg_new.refresh_col = refresh_col;
    cfg_new.sao_en = shadow_q.coding[CodingSaoBit];
    cfg_new.dbk_en = shadow_q.coding[CodingDbkBit];
    cfg_new.amp_en = shadow_q.coding[CodingAmpBit];
    cfg_new.tmvp_en = shadow_q.coding[CodingTmvpBit];
    cfg_new.stream_en = shadow_q.coding[CodingStreamBit];
    cfg_new.ring_en = shadow_q.coding[CodingRingBit];
    cfg_new.src_y_base = shadow_q.src_y;
    cfg_new.src_c_base = shadow_q.src_c;
    cfg_new.src_stride = shadow_q.src_stride;
    cfg_new.rec_y_base = rec_next_q ? shadow_q.rec1_y : shadow_q.rec0_y;
    cfg_new.rec_c_base = rec_next_q ? shadow_q.rec1_c : shadow_q.rec0_c;
    cfg_new.ref_y_base = rec_next_q ? shadow_q.rec0_y : shadow_q.rec1_y;
    cfg_new.ref_c_base = rec_next_q ? shadow_q.rec0_c : shadow_q.rec1_c;
    cfg_new.rec_stride = shadow_q.rec_stride;
    cfg_new.mv_wr_base = rec_next_q ? shadow_q.mv1 : shadow_q.mv0;
    cfg_new.mv_rd_base = rec_next_q ? shadow_q.mv0 : shadow_q.mv1;
    cfg_new.mv_stride = shadow_q.mv_stride;
    cfg_new.roi_base = shadow_q.roi;
    cfg_new.roi_stride = shadow_q.roi_stride;
    cfg_new.ring_base = shadow_q.ring;
    cfg_new.ring_size = {shadow_q.ring_size[31:4], 4'd0};
    cfg_new.ring_restart = ring_restart;
  end

  // Registers written by software. Bits 3:0 of every base and stride are
  // dropped, so memory addresses stay on 16-byte beats whatever is written.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
      irq_enable_q <= '0;
      shadow_q <= '0;
      shadow_q.width <= PicWidthReset;
      shadow_q.height <= PicHeightReset;
      shadow_q.qp_init <= QpInitReset;
      shadow_q.qp_min <= QpMinReset;
      shadow_q.qp_max <= QpMaxReset;
    end else if (reg_wr) begin
      unique case (wr_word)
        RegCtrl:        ctrl_q <= wr_new[1:0];
        RegIrqEnable:   irq_enable_q <= wr_new[NumIrq-1:0];
        RegPicSize: begin
          shadow_q.width  <= wr_new[10:0];
          shadow_q.height <= wr_new[26:16];
        end
        RegConfWin: begin
          shadow_q.conf_right  <= wr_new[7:0];
          shadow_q.conf_bottom <= wr_new[23:16];
        end
        RegFormat:      shadow_q.p010 <= wr_new[0];
        RegQp: begin
          shadow_q.qp_init <= wr_new[6:0];
          shadow_q.qp_min  <= wr_new[14:8];
          shadow_q.qp_max  <= wr_new[22:16];
        end
        RegRcMode: begin
          shadow_q.rc_mode <= wr_new[1:0];
          shadow_q.aq_en <= wr_new[4];
          shadow_q.roi_en <= wr_new[5];
          shadow_q.qg_depth <= wr_new[9:8];
        end
        RegRcFrameBits: shadow_q.rc_frame_bits <= wr_new;
        RegRcCtuBits:   shadow_q.rc_ctu_bits <= wr_new[23:0];
        RegRcPeakBits:  shadow_q.rc_peak_bits <= wr_new;
        RegGop: begin
          shadow_q.idr_period <= wr_new[15:0];
          shadow_q.refresh_width <= wr_new[21:16];
        end
        RegCoding:      shadow_q.coding <= wr_new[5:0];
        RegSrcYLo:      shadow_q.src_y[31:0] <= {wr_new[31:4], 4'd0};
        RegSrcYHi:      shadow_q.src_y[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegSrcCLo:      shadow_q.src_c[31:0] <= {wr_new[31:4], 4'd0};
        RegSrcCHi:      shadow_q.src_c[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegSrcStride:   shadow_q.src_stride <= {wr_new[15:4], 4'd0};
        RegRec0YLo:     shadow_q.rec0_y[31:0] <= {wr_new[31:4], 4'd0};
        RegRec0YHi:     shadow_q.rec0_y[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRec0CLo:     shadow_q.rec0_c[31:0] <= {wr_new[31:4], 4'd0};
        RegRec0CHi:     shadow_q.rec0_c[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRec1YLo:     shadow_q.rec1_y[31:0] <= {wr_new[31:4], 4'd0};
        RegRec1YHi:     shadow_q.rec1_y[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRec1CLo:     shadow_q.rec1_c[31:0] <= {wr_new[31:4], 4'd0};
        RegRec1CHi:     shadow_q.rec1_c[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRecStride:   shadow_q.rec_stride <= {wr_new[15:4], 4'd0};
        RegMv0Lo:       shadow_q.mv0[31:0] <= {wr_new[31:4], 4'd0};
        RegMv0Hi:       shadow_q.mv0[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegMv1Lo:       shadow_q.mv1[31:0] <= {wr_new[31:4], 4'd0};
        RegMv1Hi:       shadow_q.mv1[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegMvStride:    shadow_q.mv_stride <= {wr_new[15:4], 4'd0};
        RegRoiLo:       shadow_q.roi[31:0] <= {wr_new[31:4], 4'd0};
        RegRoiHi:       shadow_q.roi[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRoiStride:   shadow_q.roi_stride <= {wr_new[15:4], 4'd0};
        RegRingLo:      shadow_q.ring[31:0] <= {wr_new[31:4], 4'd0};
        RegRingHi:      shadow_q.ring[AxiAddrW-1:32] <= wr_new[AxiAddrW-33:0];
        RegRingSize:    shadow_q.ring_size <= {wr_new[31:4], 4'd0};
        default:        ;
      endcase
    end
  end

  // Ring read pointer, returned to 0 by the soft reset and a ring restart
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ring_rdptr_q <= '0;
    end else if (soft_reset || (start && ring_restart)) begin
      ring_rdptr_q <= '0;
    end else if (reg_wr && wr_word == RegRingRdPtr) begin
      ring_rdptr_q <= wr_new;
    end
  end

  // Status, interrupts and errors
  logic [NumErr-1:0] err_event;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_w1c;
  logic [NumErr-1:0] err_w1c;
  logic              doorbell_err;

  assign doorbell_err = cmd_start && !soft_reset && pending_q && !start;
  assign err_event = {ring_err_i, doorbell_err, overrun, wr_err_i, rd_err_i};
  assign irq_event = {|err_event, row_done_i, frame_done};
  assign irq_w1c = (reg_wr && wr_word == RegIrqStatus) ? wr_ones[NumIrq-1:0] : '0;
  assign err_w1c = (reg_wr && wr_word == RegErrStatus) ? wr_ones[NumErr-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      err_status_q <= '0;
      irq_q <= 1'b0;
      frame_count_q <= '0;
      last_bits_q <= '0;
      max_slot_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_w1c) | irq_event;
      err_status_q <= (err_status_q & ~err_w1c) | err_event;
      irq_q <= |(irq_status_q & irq_enable_q);
      if (frame_done) begin
        frame_count_q <= frame_count_q + 1'b1;
        last_bits_q   <= bits_acc_q + (ctu_bits_valid_i ? ctu_bits_i.bits : 32'd0);
      end
      if (max_slot_wr) begin
        max_slot_q <= '0;
      end else if (slot_len_valid && slot_len > max_slot_q) begin
        max_slot_q <= slot_len;
      end
    end
  end

  // Picture sequencing
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      clearing_q <= 1'b0;
      pending_q <= 1'b0;
      force_idr_q <= 1'b0;
      err_idr_q <= 1'b0;
      first_q <= 1'b1;
      busy_q <= 1'b0;
      tail_q <= 1'b0;
      row_sync_q <= 1'b0;
      poc_q <= '0;
      rec_sel_q <= 1'b0;
      rec_next_q <= 1'b0;
      refresh_next_q <= '0;
      frame_num_q <= '0;
      bits_acc_q <= '0;
      rows_done_q <= '0;
      frame_start_q <= 1'b0;
      cfg_q <= '0;
    end else begin
      clear_q <= soft_reset;
      frame_start_q <= start;

      if (soft_reset) begin
        clearing_q <= 1'b1;
      end else if (!clear_q && wr_idle_i && out_idle_i) begin
        clearing_q <= 1'b0;
      end

      // Requests that wait for the next picture
      if (soft_reset) begin
        pending_q   <= 1'b0;
        force_idr_q <= 1'b0;
      end else begin
        pending_q   <= (pending_q && !start) || cmd_start;
        force_idr_q <= (force_idr_q && !start) || cmd_force_idr;
      end
      err_idr_q <= (err_idr_q && !start) || rd_err_i || wr_err_i || ring_err_i;

      if (pipe_clear) begin
        first_q <= 1'b1;
        busy_q <= 1'b0;
        tail_q <= 1'b0;
        poc_q <= '0;
        rec_next_q <= 1'b0;
        refresh_next_q <= '0;
        frame_num_q <= '0;
      end else if (start) begin
        cfg_q <= cfg_new;
        first_q <= 1'b0;
        busy_q <= 1'b1;
        tail_q <= 1'b0;
        row_sync_q <= ctrl_q[CtrlRowSyncBit];
        poc_q <= cfg_new.poc;
        rec_sel_q <= rec_next_q;
        rec_next_q <= !rec_next_q;
        frame_num_q <= frame_num_q + 1'b1;
        if (idr || refresh_end >= (CtuColW + 2)'(act_cols)) begin
          refresh_next_q <= '0;
        end else begin
          refresh_next_q <= refresh_end[CtuColW:0];
        end
      end else begin
        if (tail_done) begin
          tail_q <= 1'b1;
        end
        if (frame_done) begin
          busy_q <= 1'b0;
          tail_q <= 1'b0;
        end
      end

      // Per-picture counters
      if (start) begin
        bits_acc_q  <= '0;
        rows_done_q <= '0;
      end else begin
        if (ctu_bits_valid_i) begin
          bits_acc_q <= bits_acc_q + ctu_bits_i.bits;
        end
        if (row_done_i && !(&rows_done_q)) begin
          rows_done_q <= rows_done_q + 1'b1;
        end
      end
    end
  end

  // Source frames and row credits
  logic src_frame_start;
  logic src_row_ready;

  assign src_frame_start = src_frame_start_i && !pipe_clear;
  assign src_row_ready   = src_row_ready_i && !pipe_clear;

  alr_ctl_credit u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (pipe_clear),
      .src_frame_start_i(src_frame_start),
      .src_row_ready_i  (src_row_ready),
      .bind_i           (start && ctrl_q[CtrlRowSyncBit]),
      .drop_i           (start && !ctrl_q[CtrlRowSyncBit]),
      .release_i        (frame_done),
      .can_bind_o       (can_bind),
      .bound_rows_o     (bound_rows),
      .seq_o            (src_seq),
      .bound_seq_o      (bound_seq),
      .open_o           (src_open),
      .overrun_o        (overrun)
  );

  assign rows_ready = row_sync_q ? bound_rows : RowCntW'(cfg_q.ctu_rows);

  // Slot scheduler
  alr_ctl_sched u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .soft_reset_i    (soft_reset),
      .clear_i         (clear_q),
      .frame_start_i   (frame_start_q),
      .ctu_cols_i      (cfg_q.ctu_cols),
      .ctu_rows_i      (cfg_q.ctu_rows),
      .rows_ready_i    (rows_ready),
      .slot_start_o    (slot_start_o),
      .tokens_o        (tokens_o),
      .fetch_done_i    (fetch_done_i),
      .ime_done_i      (ime_done_i),
      .intra_done_i    (intra_done_i),
      .rc_done_i       (rc_done_i),
      .md_done_i       (md_done_i),
      .lf_done_i       (lf_done_i),
      .cabac_done_i    (cabac_done_i),
      .tail_done_o     (tail_done),
      .slot_len_valid_o(slot_len_valid),
      .slot_len_o      (slot_len),
      .next_row_o      (next_row)
  );

  assign clear_o = clear_q;
  assign cfg_o = cfg_q;
  assign frame_start_o = frame_start_q;
  assign irq_o = irq_q;
  assign ring_rdptr_o = ring_rdptr_q;

  // AxPROT and the byte-lane address bits carry no meaning here, and the CTU index
  // of ctu_bits is only for the trace
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, ctu_bits_i.ctu_idx,
                           reg_wr_addr[1:0], reg_rd_addr[1:0]};

  // Checks
  `ALR_ASSERT(ctl_start_when_idle, start |-> !busy_q)
  `ALR_ASSERT(ctl_no_start_during_clear, clear_q |-> !frame_start_q && !slot_start_o)
  `ALR_ASSERT(ctl_cfg_stable, !start |=> $stable(cfg_q))
  `ALR_ASSERT(ctl_slot_only_busy, slot_start_o |-> busy_q)
  `ALR_ASSERT(ctl_done_only_busy, tail_done |-> busy_q)
  `ALR_ASSERT_KNOWN(ctl_outputs_known, {irq_o, clear_o, frame_start_o, slot_start_o})
  `ALR_COVER(ctl_doorbell_at_start, cmd_start && start)
  `ALR_COVER(ctl_shadow_write_at_start, reg_wr && start && wr_word == RegPicSize)
  `ALR_COVER(ctl_w1c_with_event, (irq_w1c & irq_event) != '0)
  `ALR_COVER(ctl_soft_reset_busy, soft_reset && busy_q)
  `ALR_ASSERT(ctl_ring_restart_rdptr, start && ring_restart |=> ring_rdptr_q == '0)
  `ALR_ASSERT(ctl_ps_change_idr, start && ps_change |=> cfg_q.idr)
  `ALR_COVER(ctl_ps_change_at_p, start && ps_change && !first_q && !force_idr_q && !err_idr_q)
  `ALR_COVER(ctl_ring_restart_rdptr_write,
             start && ring_restart && reg_wr && wr_word == RegRingRdPtr)

endmodule
