// Types shared by the parts of alr_fetch
package alr_fetch_pkg;

  import alr_pkg::*;

  // Ring geometry: a slot holds one column group of 8 luma columns, with the
  // 4 Cb and 4 Cr columns below it in ring B
  localparam int unsigned GroupSamples = 8;
  localparam int unsigned WordW = GroupSamples * PixW;
  localparam int unsigned RingASlots = 30;
  localparam int unsigned RingBSlots = 48;
  localparam int unsigned SlotW = 6;
  localparam int unsigned RingRowW = 8;
  localparam int unsigned ChromaWinHeight = WinHeight / 2;

  // Rows are circular too. A window that moves by up to RowMove luma rows keeps
  // its rows, and each ring holds RowMove more rows for every window after the
  // oldest one it holds at once. RowMove is the largest multiple of 4 for which
  // ring A's RAMs keep their macro count.
  localparam int unsigned RowMove = 12;
  localparam int unsigned RowMoveW = 6;
  localparam int unsigned RingALaterWindows = 1;
  localparam int unsigned RingBLaterWindows = 2;
  localparam int unsigned RingASlotBanks = 5;
  localparam int unsigned RingBSlotBanks = 8;
  localparam int unsigned SlotBankW = 3;
  localparam int unsigned RowBanks = 4;
  localparam int unsigned MaxWindows = 4;

  // Write queue entries per slot bank. Ring B's are deeper because alr_fme's
  // reads hold four to seven of its eight slot banks for long runs.
  localparam int unsigned RingAQueueDepth = 4;
  localparam int unsigned RingBQueueDepth = 16;

  // Column groups are signed because windows reach 64 samples past the edges
  localparam int unsigned GroupW = 10;

  // Picture positions and integer vectors
  localparam int unsigned PosW = 16;
  localparam int unsigned MvIntW = 14;

  typedef logic signed [PosW-1:0] pos_t;

  // Source bank layout: luma rows, then Cb rows, then Cr rows
  localparam int unsigned SrcWordW = CtuSize * PixW;
  localparam int unsigned SrcDepth = 64;
  localparam int unsigned SrcAddrW = 6;
  localparam int unsigned SrcCbBase = 32;
  localparam int unsigned SrcCrBase = 48;
  localparam int unsigned AboveGroups = 9;

  // Read jobs: one picture row, or a few raw beats
  typedef enum logic [2:0] {
    DestRingLuma = 3'd0,
    DestRingChroma = 3'd1,
    DestSrcLuma = 3'd2,
    DestSrcChroma = 3'd3,
    DestAbove = 3'd4,
    DestColMv = 3'd5,
    DestRoi = 3'd6
  } dest_e;

  typedef struct packed {
    dest_e                    dest;
    logic                     raw;
    logic                     pair_pad;
    logic                     two_per_beat;
    logic [RingRowW-1:0]      row;
    logic [1:0]               bank;
    logic signed [GroupW-1:0] first;
    logic signed [GroupW-1:0] last;
    logic signed [GroupW-1:0] clamp_lo;
    logic signed [GroupW-1:0] clamp_hi;
    logic [SlotW-1:0]         slot_a;
    logic [SlotW-1:0]         slot_b;
  } job_t;

  // One group of 8 samples leaving the beat unpacker
  typedef struct packed {
    job_t                              job;
    logic [3:0]                        index;
    logic [GroupSamples-1:0][PixW-1:0] pix;
    logic [AxiDataW-1:0]               beat;
  } unit_t;

  // Ring write queue entry
  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [RingRowW-1:0] row;
    logic [WordW-1:0]    data;
  } ring_wr_t;

  // Window as the ring keeps it
  typedef struct packed {
    logic [SlotW-1:0]    base;
    logic [2:0]          phase;
    logic [RingRowW-1:0] row;
    logic [RingRowW-1:0] chroma_row;
  } win_desc_t;

  typedef logic signed [RowMoveW-1:0] row_move_t;

  // AXI read and write requests inside the unit
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [3:0]          len;
  } axi_req_t;

endpackage
