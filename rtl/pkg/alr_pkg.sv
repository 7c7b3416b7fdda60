// Shared types, widths and unit-to-unit records of Alrescha-VENC

// Not every constant is used by every build, so unused ones are not flagged
/* verilator lint_off UNUSEDPARAM */
package alr_pkg;

  // Picture geometry
  localparam int unsigned CtuSize = 32;
  localparam int unsigned CtuLog2 = 5;
  localparam int unsigned MaxWidth = 1920;
  localparam int unsigned MaxHeight = 1088;
  localparam int unsigned MaxCtuCols = 60;
  localparam int unsigned MaxCtuRows = 34;
  localparam int unsigned PicDimW = 11;
  localparam int unsigned CtuColW = 6;
  localparam int unsigned CtuRowW = 6;
  localparam int unsigned CtuIdxW = 11;
  localparam int unsigned PixW = 10;
  localparam int unsigned ResidW = 11;
  localparam int unsigned CoefW = 16;
  localparam int unsigned PocW = 16;
  localparam int unsigned FrameCntW = 32;

  // Slot budget
  localparam int unsigned SlotCycles = 3200;
  localparam int unsigned SlotCntW = 16;
  localparam int unsigned NumStages = 5;

  // Search window
  localparam int unsigned SearchRangeX = 32;
  localparam int unsigned SearchRangeY = 16;
  localparam int unsigned WinWidth = 104;
  localparam int unsigned WinHeight = 72;
  localparam int unsigned WinCoordW = 7;
  localparam int unsigned ImeSegWidth = 33;
  localparam int unsigned RingBRows = 4;
  localparam int unsigned RingBSegWidth = 24;
  localparam int unsigned PicPadding = 64;

  // AXI4 master and AXI4-Lite slave
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxiMaxReads = 16;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxisDataW = 64;
  localparam int unsigned AxisKeepW = AxisDataW / 8;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Inter-stage bank counts (a buffer spanning k slots has k banks)
  localparam int unsigned SrcBanks = 4;
  localparam int unsigned SresBanks = 3;
  localparam int unsigned RecBanks = 2;
  localparam int unsigned SynBanks = 3;
  localparam int unsigned SaoBanks = 2;

  // Coding tree of one CTU: CU 0 is 32x32, 1..4 are 16x16, 5..20 are 8x8, z-order
  localparam int unsigned NumCuNodes = 21;
  localparam int unsigned MaxCusPerCtu = 16;
  localparam int unsigned NumPu4 = 64;
  localparam int unsigned NumQg = 16;

  // Register map offsets (bytes); fields are described in the interface specification
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrW-1:0] RegCmd = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h010;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h014;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h018;
  localparam logic [AxilAddrW-1:0] RegErrStatus = 12'h01C;
  localparam logic [AxilAddrW-1:0] RegFrameCount = 12'h020;
  localparam logic [AxilAddrW-1:0] RegLastFrameBits = 12'h024;
  localparam logic [AxilAddrW-1:0] RegMaxSlot = 12'h028;
  localparam logic [AxilAddrW-1:0] RegPoc = 12'h02C;
  localparam logic [AxilAddrW-1:0] RegRowStatus = 12'h030;
  localparam logic [AxilAddrW-1:0] RegPicSize = 12'h040;
  localparam logic [AxilAddrW-1:0] RegConfWin = 12'h044;
  localparam logic [AxilAddrW-1:0] RegFormat = 12'h048;
  localparam logic [AxilAddrW-1:0] RegQp = 12'h04C;
  localparam logic [AxilAddrW-1:0] RegRcMode = 12'h050;
  localparam logic [AxilAddrW-1:0] RegRcFrameBits = 12'h054;
  localparam logic [AxilAddrW-1:0] RegRcCtuBits = 12'h058;
  localparam logic [AxilAddrW-1:0] RegRcPeakBits = 12'h05C;
  localparam logic [AxilAddrW-1:0] RegGop = 12'h060;
  localparam logic [AxilAddrW-1:0] RegCoding = 12'h064;
  localparam logic [AxilAddrW-1:0] RegSrcYLo = 12'h080;
  localparam logic [AxilAddrW-1:0] RegSrcYHi = 12'h084;
  localparam logic [AxilAddrW-1:0] RegSrcCLo = 12'h088;
  localparam logic [AxilAddrW-1:0] RegSrcCHi = 12'h08C;
  localparam logic [AxilAddrW-1:0] RegSrcStride = 12'h090;
  localparam logic [AxilAddrW-1:0] RegRec0YLo = 12'h0A0;
  localparam logic [AxilAddrW-1:0] RegRec0YHi = 12'h0A4;
  localparam logic [AxilAddrW-1:0] RegRec0CLo = 12'h0A8;
  localparam logic [AxilAddrW-1:0] RegRec0CHi = 12'h0AC;
  localparam logic [AxilAddrW-1:0] RegRec1YLo = 12'h0B0;
  localparam logic [AxilAddrW-1:0] RegRec1YHi = 12'h0B4;
  localparam logic [AxilAddrW-1:0] RegRec1CLo = 12'h0B8;
  localparam logic [AxilAddrW-1:0] RegRec1CHi = 12'h0BC;
  localparam logic [AxilAddrW-1:0] RegRecStride = 12'h0C0;
  localparam logic [AxilAddrW-1:0] RegMv0Lo = 12'h0D0;
  localparam logic [AxilAddrW-1:0] RegMv0Hi = 12'h0D4;
  localparam logic [AxilAddrW-1:0] RegMv1Lo = 12'h0D8;
  localparam logic [AxilAddrW-1:0] RegMv1Hi = 12'h0DC;
  localparam logic [AxilAddrW-1:0] RegMvStride = 12'h0E0;
  localparam logic [AxilAddrW-1:0] RegRoiLo = 12'h0F0;
  localparam logic [AxilAddrW-1:0] RegRoiHi = 12'h0F4;
  localparam logic [AxilAddrW-1:0] RegRoiStride = 12'h0F8;
  localparam logic [AxilAddrW-1:0] RegRingLo = 12'h100;
  localparam logic [AxilAddrW-1:0] RegRingHi = 12'h104;
  localparam logic [AxilAddrW-1:0] RegRingSize = 12'h108;
  localparam logic [AxilAddrW-1:0] RegRingRdPtr = 12'h10C;
  localparam logic [AxilAddrW-1:0] RegRingWrPtr = 12'h110;

  localparam logic [AxilDataW-1:0] IdValue = 32'h414C_5256;
  localparam logic [AxilDataW-1:0] VersionValue = 32'h0001_0000;

  // Enumerations
  typedef enum logic [0:0] {
    FmtNv12 = 1'b0,
    FmtP010 = 1'b1
  } src_fmt_e;

  typedef enum logic [1:0] {
    SliceB = 2'd0,
    SliceP = 2'd1,
    SliceI = 2'd2
  } slice_type_e;

  // Same numbering as the HEVC PartMode syntax
  typedef enum logic [2:0] {
    Part2Nx2N = 3'd0,
    Part2NxN = 3'd1,
    PartNx2N = 3'd2,
    PartNxN = 3'd3,
    Part2NxnU = 3'd4,
    Part2NxnD = 3'd5,
    PartnLx2N = 3'd6,
    PartnRx2N = 3'd7
  } part_mode_e;

  typedef enum logic [1:0] {
    PredSkip = 2'd0,
    PredInter = 2'd1,
    PredIntra = 2'd2
  } pred_e;

  typedef enum logic [1:0] {
    RcFixed = 2'd0,
    RcCbr = 2'd1,
    RcVbr = 2'd2
  } rc_mode_e;

  typedef enum logic [1:0] {
    CompY = 2'd0,
    CompCb = 2'd1,
    CompCr = 2'd2
  } comp_e;

  typedef enum logic [1:0] {
    SaoOff = 2'd0,
    SaoBand = 2'd1,
    SaoEdge = 2'd2
  } sao_type_e;

  // Luma QP, signed so that elements of packed arrays keep their sign
  typedef logic signed [6:0] qp_t;

  // Motion vector in quarter luma samples
  typedef struct packed {
    logic signed [15:0] y;
    logic signed [15:0] x;
  } mv_t;

  // CTU token, one per pipeline stage
  typedef struct packed {
    logic                 valid;
    logic [CtuColW-1:0]   ctu_x;
    logic [CtuRowW-1:0]   ctu_y;
    logic [CtuIdxW-1:0]   ctu_idx;
    logic                 row_first;
    logic                 row_last;
    logic                 frame_first;
    logic                 frame_last;
    logic [1:0]           src_bank;
    logic [1:0]           sres_bank;
    logic                 rec_bank;
    logic [1:0]           syn_bank;
    logic                 sao_bank;
  } ctu_token_t;

  typedef ctu_token_t [NumStages-1:0] token_vec_t;

  // Active (shadowed) frame configuration, copied from the registers at frame start
  typedef struct packed {
    logic [PicDimW-1:0]   width;
    logic [PicDimW-1:0]   height;
    logic [CtuColW-1:0]   ctu_cols;
    logic [CtuRowW-1:0]   ctu_rows;
    logic [7:0]           conf_right;
    logic [7:0]           conf_bottom;
    src_fmt_e             fmt;
    logic [3:0]           bit_depth;
    slice_type_e          slice_type;
    logic                 idr;
    logic [PocW-1:0]      poc;
    logic [FrameCntW-1:0] frame_num;
    logic signed [6:0]    init_qp;
    logic signed [6:0]    min_qp;
    logic signed [6:0]    max_qp;
    rc_mode_e             rc_mode;
    logic                 aq_en;
    logic                 roi_en;
    logic [1:0]           qg_depth;
    logic [31:0]          rc_frame_bits;
    logic [23:0]          rc_ctu_bits;
    logic [31:0]          rc_peak_bits;
    logic [CtuColW-1:0]   refresh_width;
    logic [CtuColW:0]     refresh_col;
    logic                 sao_en;
    logic                 dbk_en;
    logic                 amp_en;
    logic                 tmvp_en;
    logic                 stream_en;
    logic                 ring_en;
    logic [AxiAddrW-1:0]  src_y_base;
    logic [AxiAddrW-1:0]  src_c_base;
    logic [15:0]          src_stride;
    logic [AxiAddrW-1:0]  ref_y_base;
    logic [AxiAddrW-1:0]  ref_c_base;
    logic [AxiAddrW-1:0]  rec_y_base;
    logic [AxiAddrW-1:0]  rec_c_base;
    logic [15:0]          rec_stride;
    logic [AxiAddrW-1:0]  mv_rd_base;
    logic [AxiAddrW-1:0]  mv_wr_base;
    logic [15:0]          mv_stride;
    logic [AxiAddrW-1:0]  roi_base;
    logic [15:0]          roi_stride;
    logic [AxiAddrW-1:0]  ring_base;
    logic [31:0]          ring_size;
    logic                 ring_restart;
  } frame_cfg_t;

  // Internal memory write client (alr_lf, alr_md, alr_cabac into the alr_fetch arbiter)
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [3:0]          len;
  } mem_wr_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } mem_wr_beat_t;

  // Source CTU broadcast in S1 and the random-access source ports of S2 and S3
  typedef enum logic [1:0] {
    SrcRowY = 2'd0,
    SrcRowCb = 2'd1,
    SrcRowCr = 2'd2,
    SrcRowAbove = 2'd3
  } src_row_kind_e;

  localparam int unsigned SrcAboveLen = 65;

  typedef struct packed {
    src_row_kind_e                      kind;
    logic [4:0]                         row;
    logic [SrcAboveLen-1:0]             avail;
    logic [SrcAboveLen-1:0][PixW-1:0]   pix;
  } src_row_t;

  typedef struct packed {
    logic [1:0] bank;
    comp_e      comp;
    logic [4:0] row;
  } src_rd_t;

  typedef logic [CtuSize-1:0][PixW-1:0] pix_row_t;

  // Search ring reads, window-relative coordinates of the reader's oldest window
  typedef struct packed {
    logic [WinCoordW-1:0] x;
    logic [WinCoordW-1:0] y;
  } ringa_rd_t;

  typedef logic [ImeSegWidth-1:0][PixW-1:0] ringa_seg_t;

  typedef struct packed {
    comp_e                comp;
    logic [WinCoordW-1:0] x;
    logic [WinCoordW-1:0] y;
  } ringb_rd_t;

  typedef logic [RingBRows-1:0][RingBSegWidth-1:0][PixW-1:0] ringb_seg_t;

  // Window and memory-side facts of one CTU, set in S0 and held for S1 and S2
  typedef struct packed {
    logic        avail;
    mv_t         mv;
  } col_mv_t;

  typedef struct packed {
    logic signed [12:0]  win_x;
    logic signed [12:0]  win_y;
    mv_t                 pmv;
    col_mv_t [5:0]       col;
    logic signed [7:0]   roi_offset;
    logic signed [12:0]  refresh_limit_x;
    logic                refresh_limited;
    logic                in_refresh_band;
    logic                refresh_edge;
  } ctu_info_t;

  // Integer search result, written in S1 and read in S2
  typedef struct packed {
    logic                             split32;
    logic [3:0]                       split16;
    part_mode_e [NumCuNodes-1:0]      part;
    mv_t [NumCuNodes-1:0][1:0]        pu_mv;
    mv_t                              ctu_mv;
  } ime_res_t;

  // Rough intra search result: three candidate modes per PU, best first
  typedef struct packed {
    logic                             split32;
    logic [3:0]                       split16;
    logic [15:0]                      nxn;
    logic [2:0][5:0]                  cand32;
    logic [3:0][2:0][5:0]             cand16;
    logic [15:0][2:0][5:0]            cand8;
    logic [NumPu4-1:0][2:0][5:0]      cand4;
  } intra_res_t;

  // Fixed terms of the frame-bit bound of one CTU, in bits
  localparam int unsigned GuardTermW = 12;

  typedef struct packed {
    logic [GuardTermW-1:0] forced_ctu;
    logic [GuardTermW-1:0] fixed;
    logic [GuardTermW-1:0] sao_max;
    logic [GuardTermW-1:0] sao_off;
    logic [GuardTermW-1:0] forced_cu;
  } guard_terms_t;

  // Quantizer targets and lambdas set by alr_rc in S1
  typedef struct packed {
    logic signed [6:0]                ctu_qp;
    qp_t [NumQg-1:0]                  qg_qp;
    logic [15:0]                      ime_lambda;
    logic [23:0]                      md_lambda;
    logic [31:0]                      bit_allow;
    guard_terms_t                     bit_terms;
  } rc_res_t;

  // Transform and quantization engine, 32 samples a beat in raster order of the block
  typedef logic [CtuSize-1:0][ResidW-1:0] resid_beat_t;
  typedef logic [CtuSize-1:0][CoefW-1:0] coef_beat_t;

  typedef struct packed {
    logic [2:0]          log2_size;
    logic                dst;
    comp_e               comp;
    logic signed [7:0]   qp;
    logic [3:0]          bit_depth;
    logic                intra;
  } tq_cmd_t;

  typedef struct packed {
    logic [39:0] distortion;
    logic [10:0] num_nz;
    logic        cbf;
    logic        pzb;
    logic [19:0] abs_sum;
  } tq_stat_t;

  // Interpolation and SATD engine
  typedef enum logic [2:0] {
    FmeOpPredLuma = 3'd0,
    FmeOpSatdLuma = 3'd1,
    FmeOpPredChroma = 3'd2,
    FmeOpRefine = 3'd3
  } fme_op_e;

  typedef struct packed {
    fme_op_e      op;
    logic [4:0]   x;
    logic [4:0]   y;
    logic [5:0]   w;
    logic [5:0]   h;
    mv_t          mv;
    logic         quarter_step;
    logic [3:0]   bit_depth;
  } fme_cmd_t;

  // FmeOpRefine result: nine points mv + step·(dx, dy), index 3·(dy + 1) + (dx + 1)
  localparam int unsigned RefinePoints = 9;

  typedef struct packed {
    mv_t                                center;
    logic [RefinePoints-1:0]            in_window;
    logic [RefinePoints-1:0][23:0]      satd;
  } fme_refine_t;

  typedef struct packed {
    logic               in_window;
    logic [23:0]        satd;
    mv_t                mv;
    logic [31:0]        cost;
  } fme_stat_t;

  // Intra prediction engine used by alr_md; neighbours left to right are
  // p[-1][2N-1]..p[-1][0], p[-1][-1], p[0][-1]..p[2N-1][-1]
  localparam int unsigned IntraNbrLen = 4 * CtuSize + 1;

  typedef struct packed {
    comp_e                              comp;
    logic [2:0]                         log2_size;
    logic [5:0]                         mode;
    logic [3:0]                         bit_depth;
    logic                               no_right_edge;
    logic [IntraNbrLen-1:0]             avail;
    logic [IntraNbrLen-1:0][PixW-1:0]   nbr;
  } ipred_cmd_t;

  typedef logic [CtuSize-1:0][PixW-1:0] pred_beat_t;

  // CU syntax record written by alr_md and read by alr_cabac
  typedef struct packed {
    logic [1:0]          x8;
    logic [1:0]          y8;
    logic [2:0]          log2_size;
    pred_e               pred;
    part_mode_e          part;
    logic [1:0]          merge_flag;
    logic [1:0][2:0]     merge_idx;
    logic [1:0]          mvp_flag;
    mv_t [1:0]           mvd;
    mv_t [1:0]           mv;
    logic [3:0]          prev_intra_flag;
    logic [3:0][1:0]     mpm_idx;
    logic [3:0][4:0]     rem_mode;
    logic [3:0][5:0]     luma_mode;
    logic [2:0]          chroma_pred_mode;
    logic [5:0]          chroma_mode;
    logic                rqt_root_cbf;
    logic [3:0]          cbf_luma;
    // Chroma cbf per TU: entry 0 alone for a CU with one chroma TU (2N×2N, and
    // 8×8 CUs whose 4×4 luma TUs share their parent's chroma), entries 0 to 3
    // for the four TUs of a split 16×16 or 32×32 CU
    logic [3:0]          cbf_cb;
    logic [3:0]          cbf_cr;
    logic                qp_delta_coded;
    logic signed [6:0]   qp_delta;
    logic signed [6:0]   qp_y;
    // Level of the S2 cycle guard, 0 to 4, for the decision trace only
    logic [2:0]          guard_level;
    // Set when the frame-bit guard forced the CU to skip, or to intra without
    // residual where inter is not allowed
    logic                frame_guard;
  } cu_syn_t;

  typedef struct packed {
    logic                 split32;
    logic [3:0]           split16;
    logic [4:0]           num_cu;
    logic [15:0]          bin_bound;
  } ctu_syn_t;

  typedef struct packed {
    logic [1:0] bank;
    comp_e      comp;
    logic [2:0] sb_x;
    logic [2:0] sb_y;
  } coef_rd_t;

  typedef logic [15:0][CoefW-1:0] coef_sb_t;

  // Reconstruction and deblocking edge data written by alr_md and read by alr_lf
  typedef struct packed {
    logic       bank;
    comp_e      comp;
    logic [4:0] row;
  } rec_rd_t;

  typedef struct packed {
    logic [3:0][7:0][1:0]          bs_v;
    logic [3:0][7:0][1:0]          bs_h;
    qp_t [15:0]                    qp_y;
    // Set when the frame-bit guard acted in the CTU, which then gets no SAO
    logic                          sao_off;
  } dbk_edge_t;

  // SAO parameters of one CTU written by alr_lf and read by alr_cabac
  typedef struct packed {
    sao_type_e                 type_idx;
    logic [4:0]                band_pos;
    logic [1:0]                eo_class;
    logic signed [3:0][5:0]    offset;
  } sao_comp_t;

  typedef struct packed {
    logic                merge_left;
    logic                merge_up;
    sao_comp_t [2:0]     comp;
  } sao_param_t;

  // Per-CTU decision trace, exported for verification from the syntax buffer
  typedef struct packed {
    logic [CtuIdxW-1:0]  ctu_idx;
    logic [31:0]         bits;
  } ctu_bits_t;

/* verilator lint_on UNUSEDPARAM */

endpackage
