// Cover points of the test plan, bound into the design
`include "alr_assert.svh"

// Coded decisions, as alr_cabac reads them, and the memory and stream traffic at the ports
module alr_tb_cover
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         clear_i,
    input logic                         syn_rd_valid_i,
    input cu_syn_t                      syn_rd_cu_i,
    input logic                         sao_valid_i,
    input sao_param_t                   sao_i,
    input logic                         arvalid_i,
    input logic                         arready_i,
    input logic      [AxiAddrW-1:0]     araddr_i,
    input logic                         rvalid_i,
    input logic                         rready_i,
    input logic                         rlast_i,
    input logic      [         1:0]     rresp_i,
    input logic                         awvalid_i,
    input logic                         awready_i,
    input logic      [AxiAddrW-1:0]     awaddr_i,
    input logic                         bvalid_i,
    input logic                         bready_i,
    input logic      [         1:0]     bresp_i,
    input logic                         tvalid_i,
    input logic                         tready_i,
    input logic                         tlast_i
);

  localparam int NumModes = 35;
  localparam int NumClasses = 7;

  typedef enum int {
    ClassSrcLuma,
    ClassSrcChroma,
    ClassRefLuma,
    ClassRefChroma,
    ClassMotion,
    ClassRoi,
    ClassRing
  } class_e;

  function automatic class_e class_of(logic [AxiAddrW-1:0] addr);
    case (region_e'(int'((addr - AxiAddrW'(MapBase)) >> RegionLog2)))
      RegionSrc0Y, RegionSrc1Y: return ClassSrcLuma;
      RegionSrc0C, RegionSrc1C: return ClassSrcChroma;
      RegionRec0Y, RegionRec1Y: return ClassRefLuma;
      RegionRec0C, RegionRec1C: return ClassRefChroma;
      RegionMv0, RegionMv1: return ClassMotion;
      RegionRoi: return ClassRoi;
      default: return ClassRing;
    endcase
  endfunction

  // CU records
  logic cu;
  logic intra;
  logic inter;

  assign cu = syn_rd_valid_i;
  assign intra = cu && syn_rd_cu_i.pred == PredIntra;
  assign inter = cu && syn_rd_cu_i.pred == PredInter;

  for (genvar size = 3; size <= 5; size++) begin : g_size
    `ALR_COVER(skip, cu && syn_rd_cu_i.pred == PredSkip && syn_rd_cu_i.log2_size == 3'(size))
    `ALR_COVER(intra_2nx2n, intra && syn_rd_cu_i.log2_size == 3'(size) &&
               syn_rd_cu_i.part == Part2Nx2N)
    for (genvar part = 0; part < 8; part++) begin : g_part
      // Inter N×N is not coded, and AMP exists only above 8×8
      if (part != int'(PartNxN) && (size > 3 || part < int'(Part2NxnU))) begin : g_inter
        `ALR_COVER(inter_part, inter && syn_rd_cu_i.log2_size == 3'(size) &&
                   syn_rd_cu_i.part == part_mode_e'(part))
      end
    end
  end
  `ALR_COVER(intra_nxn, intra && syn_rd_cu_i.log2_size == 3'd3 && syn_rd_cu_i.part == PartNxN)

  // Luma intra modes per PU size, 4×4 from the N×N PUs
  for (genvar mode = 0; mode < NumModes; mode++) begin : g_mode
    for (genvar size = 3; size <= 5; size++) begin : g_size
      `ALR_COVER(luma, intra && syn_rd_cu_i.log2_size == 3'(size) &&
                 syn_rd_cu_i.part == Part2Nx2N && syn_rd_cu_i.luma_mode[0] == 6'(mode))
    end
    `ALR_COVER(luma_4x4, intra && syn_rd_cu_i.part == PartNxN &&
               syn_rd_cu_i.luma_mode[0] == 6'(mode) || intra && syn_rd_cu_i.part == PartNxN &&
               syn_rd_cu_i.luma_mode[1] == 6'(mode) || intra && syn_rd_cu_i.part == PartNxN &&
               syn_rd_cu_i.luma_mode[2] == 6'(mode) || intra && syn_rd_cu_i.part == PartNxN &&
               syn_rd_cu_i.luma_mode[3] == 6'(mode))
  end
  for (genvar mode = 0; mode < 5; mode++) begin : g_chroma
    `ALR_COVER(chroma, intra && syn_rd_cu_i.chroma_pred_mode == 3'(mode))
  end

  // Merge candidates chosen, by either PU
  for (genvar index = 0; index < 5; index++) begin : g_merge
    `ALR_COVER(merge, cu && (syn_rd_cu_i.merge_flag[0] && syn_rd_cu_i.merge_idx[0] == 3'(index) ||
                             syn_rd_cu_i.merge_flag[1] && syn_rd_cu_i.merge_idx[1] == 3'(index)))
  end

  // Cycle guard levels and frame-bit guard forcing
  for (genvar level = 0; level < 7; level++) begin : g_cycle_guard
    `ALR_COVER(cycle_level, cu && syn_rd_cu_i.guard_level == 3'(level))
  end
  `ALR_COVER(frame_guard_skip, cu && syn_rd_cu_i.frame_guard && syn_rd_cu_i.pred == PredSkip)
  `ALR_COVER(frame_guard_intra, intra && syn_rd_cu_i.frame_guard)

  // SAO of luma and of chroma: every type, every edge class and the band positions at both
  // ends of the range, where the four bands wrap past band 31
  for (genvar comp = 0; comp < 2; comp++) begin : g_sao
    for (genvar kind = 0; kind < 3; kind++) begin : g_type
      `ALR_COVER(sao_type, sao_valid_i && int'(sao_i.comp[comp].type_idx) == kind)
    end
    for (genvar class_index = 0; class_index < 4; class_index++) begin : g_edge
      `ALR_COVER(edge_class, sao_valid_i && sao_i.comp[comp].type_idx == SaoEdge &&
                 sao_i.comp[comp].eo_class == 2'(class_index))
    end
    for (genvar band = 0; band < 32; band++) begin : g_band
      if (band == 0 || band >= 28) begin : g_end
        `ALR_COVER(band_position, sao_valid_i && sao_i.comp[comp].type_idx == SaoBand &&
                   sao_i.comp[comp].band_pos == 5'(band))
      end
    end
  end
  `ALR_COVER(sao_merge_left, sao_valid_i && sao_i.merge_left)
  `ALR_COVER(sao_merge_up, sao_valid_i && sao_i.merge_up)

  // Bursts in flight, one ID each way, so responses come in request order. The design keeps
  // at most 16 reads open, and the write depth is only a bound for the testbench.
  localparam int Depth = 64;

  class_e     read_class [Depth];
  class_e     write_class[Depth];
  int         read_head;
  int         read_tail;
  int         write_head;
  int         write_tail;
  logic       packet_open;
  class_e     rclass;
  class_e     bclass;
  logic       ar_take;
  logic       r_done;
  logic       aw_take;
  logic       b_take;

  assign ar_take = arvalid_i && arready_i;
  assign r_done = rvalid_i && rready_i && rlast_i;
  assign aw_take = awvalid_i && awready_i;
  assign b_take = bvalid_i && bready_i;
  assign rclass = read_class[read_head%Depth];
  assign bclass = write_class[write_head%Depth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head   <= 0;
      read_tail   <= 0;
      write_head  <= 0;
      write_tail  <= 0;
      packet_open <= 1'b0;
    end else begin
      if (ar_take) read_class[read_tail%Depth] <= class_of(araddr_i);
      if (aw_take) write_class[write_tail%Depth] <= class_of(awaddr_i);
      read_tail  <= read_tail + int'(ar_take);
      read_head  <= read_head + int'(r_done);
      write_tail <= write_tail + int'(aw_take);
      write_head <= write_head + int'(b_take);
      if (tvalid_i && tready_i) packet_open <= !tlast_i;
    end
  end

  // Error responses on every read client and every write client
  for (genvar kind = 2; kind <= 3; kind++) begin : g_resp
    for (genvar client = 0; client < NumClasses; client++) begin : g_client
      if (client != int'(ClassRing)) begin : g_read
        `ALR_COVER(read, rvalid_i && rready_i && rresp_i == 2'(kind) && int'(rclass) == client)
      end
      if (client >= int'(ClassRefLuma) && client != int'(ClassRoi)) begin : g_write
        `ALR_COVER(write, bvalid_i && bready_i && bresp_i == 2'(kind) && int'(bclass) == client)
      end
    end
  end

  // Resets in mid-traffic. The block reset is seen at the first clock edge of the reset.
  logic reset_q;

  always_ff @(posedge clk_i) reset_q <= rst_ni;

  `ALR_COVER(hard_reset_reads, reset_q && !rst_ni && read_tail != read_head, clk_i, 1'b1)
  `ALR_COVER(hard_reset_writes, reset_q && !rst_ni && write_tail != write_head, clk_i, 1'b1)
  `ALR_COVER(hard_reset_packet, reset_q && !rst_ni && packet_open, clk_i, 1'b1)
  `ALR_COVER(soft_reset_reads, clear_i && read_tail != read_head)
  `ALR_COVER(soft_reset_writes, clear_i && write_tail != write_head)
  `ALR_COVER(soft_reset_packet, clear_i && packet_open)

endmodule

// Stream ring pointer wrapping to the ring start
module alr_tb_cover_ring (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        enable_i,
    input logic [31:0] wrptr_i
);

  logic [31:0] wrptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrptr_q <= '0;
    else wrptr_q <= wrptr_i;
  end

  `ALR_COVER(ring_wrap, enable_i && wrptr_i < wrptr_q)

endmodule

// Bin guard outcome of each block with a residual, and the frame-bit guard's drops
module alr_tb_cover_guard (
    input logic clk_i,
    input logic rst_ni,
    input logic intra_picture_i,
    input logic decide_i,
    input logic cbf_i,
    input logic fits_i,
    input logic bits_fit_i
);

  `ALR_COVER(keep_i, decide_i && cbf_i && fits_i && bits_fit_i && intra_picture_i)
  `ALR_COVER(keep_p, decide_i && cbf_i && fits_i && bits_fit_i && !intra_picture_i)
  `ALR_COVER(drop_i, decide_i && cbf_i && !fits_i && intra_picture_i)
  `ALR_COVER(drop_p, decide_i && cbf_i && !fits_i && !intra_picture_i)
  `ALR_COVER(frame_bits_drop, decide_i && cbf_i && fits_i && !bits_fit_i)

endmodule

bind alr_venc alr_tb_cover u_tb_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .syn_rd_valid_i(syn_rd_valid),
    .syn_rd_cu_i   (syn_rd_cu),
    .sao_valid_i   (syn_rd_valid && syn_rd_idx == '0 && tokens[4].valid),
    .sao_i         (sao_param[tokens[4].sao_bank]),
    .arvalid_i     (m_axi_arvalid_o),
    .arready_i     (m_axi_arready_i),
    .araddr_i      (m_axi_araddr_o),
    .rvalid_i      (m_axi_rvalid_i),
    .rready_i      (m_axi_rready_o),
    .rlast_i       (m_axi_rlast_i),
    .rresp_i       (m_axi_rresp_i),
    .awvalid_i     (m_axi_awvalid_o),
    .awready_i     (m_axi_awready_i),
    .awaddr_i      (m_axi_awaddr_o),
    .bvalid_i      (m_axi_bvalid_i),
    .bready_i      (m_axi_bready_o),
    .bresp_i       (m_axi_bresp_i),
    .tvalid_i      (m_axis_tvalid_o),
    .tready_i      (m_axis_tready_i),
    .tlast_i       (m_axis_tlast_o)
);

bind alr_cabac_ring alr_tb_cover_ring u_tb_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(enable_i),
    .wrptr_i (wrptr_o)
);

bind alr_md_guard alr_tb_cover_guard u_tb_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .intra_picture_i(intra_picture_i),
    .decide_i       (stage1_q),
    .cbf_i          (cbf_q),
    .fits_i         (fits),
    .bits_fit_i     (bits_fit_i)
);
