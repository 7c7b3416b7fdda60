// Register fields and internal records of alr_ctl
package alr_ctl_pkg;

  import alr_pkg::*;

  // Widths
  localparam int unsigned SrcSeqW = 8;
  localparam int unsigned RowCntW = 6;
  localparam int unsigned SlotLenW = 24;

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlRowSyncBit = 1;
  localparam int unsigned CmdStartBit = 0;
  localparam int unsigned CmdForceIdrBit = 1;
  localparam int unsigned CmdSoftResetBit = 2;

  // Interrupts are frame done, row done, error (bits 0 to 2), and errors are
  // AXI read, AXI write, source overrun, doorbell, stream ring write (bits 0 to 4)
  localparam int unsigned NumIrq = 3;
  localparam int unsigned NumErr = 5;

  // Reset values of the shadow registers
  localparam logic [10:0] PicWidthReset = 11'd1920;
  localparam logic [10:0] PicHeightReset = 11'd1080;
  localparam logic signed [6:0] QpInitReset = 7'sd32;
  localparam logic signed [6:0] QpMinReset = 7'sd0;
  localparam logic signed [6:0] QpMaxReset = 7'sd51;

  // Shadow register set as software wrote it
  typedef struct packed {
    logic [10:0]         width;
    logic [10:0]         height;
    logic [7:0]          conf_right;
    logic [7:0]          conf_bottom;
    logic                p010;
    logic signed [6:0]   qp_init;
    logic signed [6:0]   qp_min;
    logic signed [6:0]   qp_max;
    logic [1:0]          rc_mode;
    logic                aq_en;
    logic                roi_en;
    logic [1:0]          qg_depth;
    logic [31:0]         rc_frame_bits;
    logic [23:0]         rc_ctu_bits;
    logic [31:0]         rc_peak_bits;
    logic [15:0]         idr_period;
    logic [5:0]          refresh_width;
    logic [5:0]          coding;
    logic [AxiAddrW-1:0] src_y;
    logic [AxiAddrW-1:0] src_c;
    logic [15:0]         src_stride;
    logic [AxiAddrW-1:0] rec0_y;
    logic [AxiAddrW-1:0] rec0_c;
    logic [AxiAddrW-1:0] rec1_y;
    logic [AxiAddrW-1:0] rec1_c;
    logic [15:0]         rec_stride;
    logic [AxiAddrW-1:0] mv0;
    logic [AxiAddrW-1:0] mv1;
    logic [15:0]         mv_stride;
    logic [AxiAddrW-1:0] roi;
    logic [15:0]         roi_stride;
    logic [AxiAddrW-1:0] ring;
    logic [31:0]         ring_size;
  } shadow_t;

  // CODING bits
  localparam int unsigned CodingSaoBit = 0;
  localparam int unsigned CodingDbkBit = 1;
  localparam int unsigned CodingAmpBit = 2;
  localparam int unsigned CodingTmvpBit = 3;
  localparam int unsigned CodingStreamBit = 4;
  localparam int unsigned CodingRingBit = 5;

endpackage
