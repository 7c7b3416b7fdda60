// Cover points of the test plan, bound into the design
`include "alr_assert.svh"

// Memory and stream traffic at the ports. The coded decisions are counted from the trace.
module alr_tb_cover
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         clear_i,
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

  // Error responses on every read client and every write client. Each is a point of its own,
  // because the simulator's coverage merges the points of a generate loop into one.
  `ALR_COVER(read_slverr_src_luma, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassSrcLuma)
  `ALR_COVER(read_slverr_src_chroma, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassSrcChroma)
  `ALR_COVER(read_slverr_ref_luma, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassRefLuma)
  `ALR_COVER(read_slverr_ref_chroma, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassRefChroma)
  `ALR_COVER(read_slverr_motion, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassMotion)
  `ALR_COVER(read_slverr_roi, rvalid_i && rready_i && rresp_i == 2'd2 && rclass == ClassRoi)
  `ALR_COVER(read_decerr_src_luma, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassSrcLuma)
  `ALR_COVER(read_decerr_src_chroma, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassSrcChroma)
  `ALR_COVER(read_decerr_ref_luma, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassRefLuma)
  `ALR_COVER(read_decerr_ref_chroma, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassRefChroma)
  `ALR_COVER(read_decerr_motion, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassMotion)
  `ALR_COVER(read_decerr_roi, rvalid_i && rready_i && rresp_i == 2'd3 && rclass == ClassRoi)
  `ALR_COVER(write_slverr_rec_luma, bvalid_i && bready_i && bresp_i == 2'd2 && bclass == ClassRefLuma)
  `ALR_COVER(write_slverr_rec_chroma, bvalid_i && bready_i && bresp_i == 2'd2 && bclass == ClassRefChroma)
  `ALR_COVER(write_slverr_motion, bvalid_i && bready_i && bresp_i == 2'd2 && bclass == ClassMotion)
  `ALR_COVER(write_slverr_ring, bvalid_i && bready_i && bresp_i == 2'd2 && bclass == ClassRing)
  `ALR_COVER(write_decerr_rec_luma, bvalid_i && bready_i && bresp_i == 2'd3 && bclass == ClassRefLuma)
  `ALR_COVER(write_decerr_rec_chroma, bvalid_i && bready_i && bresp_i == 2'd3 && bclass == ClassRefChroma)
  `ALR_COVER(write_decerr_motion, bvalid_i && bready_i && bresp_i == 2'd3 && bclass == ClassMotion)
  `ALR_COVER(write_decerr_ring, bvalid_i && bready_i && bresp_i == 2'd3 && bclass == ClassRing)

  // Resets in mid-traffic. The block reset is seen at the first clock edge of the reset. The
  // counters above are cleared by rst_ni itself before that edge, so what was in flight when
  // it came is kept at every edge in flops without reset. reset_q starts low, so the reset at
  // time 0 never counts, whatever the random start state of the other flops.
  logic reset_q = 1'b0;
  logic reads_open_q;
  logic writes_open_q;
  logic packet_open_q;

  always_ff @(posedge clk_i) begin
    reset_q       <= rst_ni;
    reads_open_q  <= read_tail + int'(ar_take) != read_head + int'(r_done);
    writes_open_q <= write_tail + int'(aw_take) != write_head + int'(b_take);
    packet_open_q <= tvalid_i && tready_i ? !tlast_i : packet_open;
  end

  `ALR_COVER(hard_reset_reads, reset_q && !rst_ni && reads_open_q, clk_i, 1'b1)
  `ALR_COVER(hard_reset_writes, reset_q && !rst_ni && writes_open_q, clk_i, 1'b1)
  `ALR_COVER(hard_reset_packet, reset_q && !rst_ni && packet_open_q, clk_i, 1'b1)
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
