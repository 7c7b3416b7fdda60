// Proof harness of one search ring, with allocations as the fetch sequencer makes them
module alr_fetch_ring_fv
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter int unsigned Slots      = 16,
    parameter bit          RingB      = 1'b0,
    parameter int unsigned SlotBanks  = RingB ? RingBSlotBanks : RingASlotBanks,
    parameter int unsigned WindowRows = 8,
    parameter int unsigned MaxMove    = 4,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned MaxSpan    = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      alloc_valid_i,
    input logic      [    SlotW-1:0] alloc_base_i,
    input logic      [          2:0] alloc_phase_i,
    input logic      [    SlotW-1:0] alloc_count_i,
    input logic                      alloc_reuse_i,
    input row_move_t                 alloc_move_i,
    input row_move_t                 alloc_chroma_move_i,
    input logic                      release_i,
    input logic                      wr_valid_i,
    input ring_wr_t                  wr_i,
    input logic                      rd_valid_i,
    input logic      [WinCoordW-1:0] rd_x_i,
    input logic      [WinCoordW-1:0] rd_y_i,
    input logic                      rd_chroma_i,
    input logic                      rd_cr_i
);

  localparam int unsigned OutW = RingB ? $bits(ringb_seg_t) : $bits(ringa_seg_t);
  localparam int unsigned LaterWindows = RingB ? RingBLaterWindows : RingALaterWindows;
  localparam int unsigned ChromaRows = WindowRows / 2;
  localparam int unsigned LumaRingRows = WindowRows + LaterWindows * MaxMove;
  localparam int unsigned ChromaRingRows = ChromaRows + LaterWindows * MaxMove / 2;

  logic [SlotW-1:0] wr_ptr;
  logic [SlotW-1:0] free;
  logic             newest_valid;
  logic [SlotW-1:0] newest_base;
  logic [      2:0] windows;
  logic             wr_ready;
  logic             idle;
  logic             data_valid;
  logic [ OutW-1:0] data;

  alr_fetch_ring #(
      .Slots     (Slots),
      .RingB     (RingB),
      .SlotBanks (SlotBanks),
      .QueueDepth(QueueDepth),
      .WindowRows(WindowRows),
      .MaxMove   (MaxMove)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_base_i       (alloc_base_i),
      .alloc_phase_i      (alloc_phase_i),
      .alloc_count_i      (alloc_count_i),
      .alloc_reuse_i      (alloc_reuse_i),
      .alloc_move_i       (alloc_move_i),
      .alloc_chroma_move_i(alloc_chroma_move_i),
      .wr_ptr_o           (wr_ptr),
      .free_o             (free),
      .newest_valid_o     (newest_valid),
      .newest_base_o      (newest_base),
      .windows_o          (windows),
      .release_i          (release_i),
      .wr_valid_i         (wr_valid_i),
      .wr_ready_o         (wr_ready),
      .wr_i               (wr_i),
      .idle_o             (idle),
      .rd_valid_i         (rd_valid_i),
      .rd_x_i             (rd_x_i),
      .rd_y_i             (rd_y_i),
      .rd_chroma_i        (rd_chroma_i),
      .rd_cr_i            (rd_cr_i),
      .data_valid_o       (data_valid),
      .data_o             (data)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  function automatic logic [SlotW-1:0] ahead(input logic [SlotW-1:0] from,
                                             input logic [SlotW-1:0] to);
    logic [SlotW:0] sum;
    sum = (SlotW + 1)'(to) + (SlotW + 1)'(Slots) - (SlotW + 1)'(from);
    return (sum >= (SlotW + 1)'(Slots)) ? SlotW'(sum - (SlotW + 1)'(Slots)) : SlotW'(sum);
  endfunction

  // Windows held as the ring counts them
  logic [2:0] count;

  assign count = 3'(u_dut.count_q);

  // The sequencer allocates between fills, into free slots, either fresh at the
  // write pointer or reusing the tail of the newest window with a bounded row
  // move while the ring holds at most LaterWindows windows. It writes any row
  // of the newest window, which covers the rows it really writes.
  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i) begin
        assume (!clear_i && idle && !wr_valid_i && (count < 3'(MaxWindows)));
        // An allocation always leaves one slot free, as the sequencer allocates
        assume (alloc_count_i < free && alloc_base_i < SlotW'(Slots));
        assume (32'(ahead(alloc_base_i, wr_ptr)) + 32'(alloc_count_i) <= MaxSpan);
        if (alloc_reuse_i) begin
          assume (newest_valid && (ahead(newest_base, alloc_base_i) < ahead(newest_base, wr_ptr)));
          assume (windows <= 3'(LaterWindows));
          assume ((alloc_move_i <= row_move_t'(MaxMove)) &&
                  (alloc_move_i >= -row_move_t'(MaxMove)));
          assume ((alloc_chroma_move_i <= row_move_t'(MaxMove / 2)) &&
                  (alloc_chroma_move_i >= -row_move_t'(MaxMove / 2)));
        end else begin
          assume (alloc_base_i == wr_ptr);
        end
      end
      if (wr_valid_i) begin
        assume (newest_valid);
        assume (ahead(newest_base, wr_i.slot) < ahead(newest_base, wr_ptr));
        assume (wr_i.slot < SlotW'(Slots));
        assume (32'(wr_i.row) < WindowRows + (RingB ? ChromaRows : 0));
      end
      if (release_i || rd_valid_i) assume (newest_valid);
      if (rd_valid_i) assume (32'(rd_y_i) < ((RingB && rd_chroma_i) ? ChromaRows : WindowRows));

      // Readers release a window only in a later slot than its fill, so the
      // newest window leaves only once its writes are in
      if (release_i && (count == 3'd1)) assume (idle && !wr_valid_i);
    end
  end

  // Support for induction: every write waiting in a bank queue lies in the newest
  // window, and the queue pointers agree with its count

  // Slot is one of the slots of slot bank sb
  function automatic logic bank_slot(input logic [SlotW-1:0] sb, input logic [SlotW-1:0] slot);
    logic found;
    found = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      found |= (slot == SlotW'(s)) && (sb == SlotW'(s % SlotBanks));
    end
    return found;
  endfunction

  // Ring row inside the newest window's rows
  function automatic logic newest_row(input logic [RingRowW-1:0] row,
                                      input logic [RingRowW-1:0] luma_row,
                                      input logic [RingRowW-1:0] chroma_row);
    logic [RingRowW:0] luma_ahead;
    logic [RingRowW:0] chroma_ahead;
    luma_ahead = (row >= luma_row) ? (RingRowW + 1)'(row - luma_row) :
        (RingRowW + 1)'(row) + (RingRowW + 1)'(LumaRingRows) - (RingRowW + 1)'(luma_row);
    chroma_ahead = (row >= (RingRowW + 1)'(LumaRingRows) + chroma_row) ?
        (RingRowW + 1)'(row) - (RingRowW + 1)'(LumaRingRows) - (RingRowW + 1)'(chroma_row) :
        (RingRowW + 1)'(row) + (RingRowW + 1)'(ChromaRingRows) - (RingRowW + 1)'(LumaRingRows) -
        (RingRowW + 1)'(chroma_row);
    if (row < RingRowW'(LumaRingRows)) begin
      return luma_ahead < (RingRowW + 1)'(WindowRows);
    end
    return RingB && (row < RingRowW'(LumaRingRows + ChromaRingRows)) &&
        (chroma_ahead < (RingRowW + 1)'(ChromaRows));
  endfunction

  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  for (genvar sb = 0; sb < SlotBanks; sb++) begin : g_queue_check
    always_comb begin
      if (rst_ni) begin
        assert (u_dut.g_queue[sb].u_queue.count_q <= QueueCountW'(QueueDepth));
        assert (u_dut.g_queue[sb].u_queue.wr_ptr_q ==
                QueuePtrW'(u_dut.g_queue[sb].u_queue.rd_ptr_q + u_dut.g_queue[sb].u_queue.count_q));
        for (int i = 0; i < QueueDepth; i++) begin
          ring_wr_t entry;
          entry = ring_wr_t'(u_dut.g_queue[sb].u_queue.mem_q[
              QueuePtrW'(u_dut.g_queue[sb].u_queue.rd_ptr_q + QueuePtrW'(i))]);
          if (QueueCountW'(i) < u_dut.g_queue[sb].u_queue.count_q) begin
            assert (bank_slot(SlotW'(sb), entry.slot) && (entry.slot < SlotW'(Slots)));
            assert (newest_valid && (ahead(newest_base, entry.slot) < ahead(newest_base, wr_ptr)));
            assert (newest_row(entry.row, u_dut.fill_row_q, u_dut.fill_chroma_row_q));
          end
        end
      end
    end
  end

endmodule
