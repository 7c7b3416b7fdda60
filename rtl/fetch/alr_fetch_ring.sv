// One search ring. Slots of one column group are spread over the slot banks
// (slot modulo their count) and 4 row banks of single-port RAM, so a read
// touches at most 7 slot banks, and each slot bank has a short write queue
// that drains whenever the reader leaves that bank alone. Windows are kept as
// runs of slots between the release pointer and the write pointer, and the
// rows of a slot form a circle too, so each window also has a first ring row.
// The reader addresses the oldest window, and writes address the newest.
`include "alr_assert.svh"

module alr_fetch_ring
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter int unsigned Slots        = RingASlots,
    parameter bit          RingB        = 1'b0,
    parameter int unsigned SlotBanks    = RingB ? RingBSlotBanks : RingASlotBanks,
    parameter int unsigned OutW         = RingB ? $bits(ringb_seg_t) : $bits(ringa_seg_t),
    parameter int unsigned QueueDepth   = RingB ? RingBQueueDepth : RingAQueueDepth,
    parameter int unsigned WindowRows   = WinHeight,
    parameter int unsigned MaxMove      = RowMove,
    parameter int unsigned LaterWindows = RingB ? RingBLaterWindows : RingALaterWindows
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Window allocation and release
    input  logic                  alloc_valid_i,
    input  logic      [SlotW-1:0] alloc_base_i,
    input  logic      [      2:0] alloc_phase_i,
    input  logic      [SlotW-1:0] alloc_count_i,
    input  logic                  alloc_reuse_i,
    input  row_move_t             alloc_move_i,
    input  row_move_t             alloc_chroma_move_i,
    output logic      [SlotW-1:0] wr_ptr_o,
    output logic      [SlotW-1:0] free_o,
    output logic                  newest_valid_o,
    output logic      [SlotW-1:0] newest_base_o,
    output logic      [      2:0] windows_o,
    input  logic                  release_i,

    // Fill
    input  logic     wr_valid_i,
    output logic     wr_ready_o,
    input  ring_wr_t wr_i,
    output logic     idle_o,

    // Reader
    input  logic                 rd_valid_i,
    input  logic [WinCoordW-1:0] rd_x_i,
    input  logic [WinCoordW-1:0] rd_y_i,
    input  logic                 rd_chroma_i,
    input  logic                 rd_cr_i,
    output logic                 data_valid_o,
    output logic [     OutW-1:0] data_o
);

  localparam int unsigned ChromaRows = WindowRows / 2;
  localparam int unsigned LumaRingRows = WindowRows + LaterWindows * MaxMove;
  localparam int unsigned ChromaRingRows = ChromaRows + LaterWindows * MaxMove / 2;
  localparam int unsigned RowsPerSlot = RingB ? (LumaRingRows + ChromaRingRows) : LumaRingRows;
  localparam int unsigned RowsPerBank = RowsPerSlot / RowBanks;
  localparam int unsigned SlotsPerBank = Slots / SlotBanks;
  localparam int unsigned IndexW = (SlotsPerBank > 1) ? $clog2(SlotsPerBank) : 1;
  localparam int unsigned BankDepth = SlotsPerBank * RowsPerBank;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned ReadSlots = RingB ? 7 : 5;
  localparam int unsigned ReadRows = RingB ? RingBRows : 1;
  localparam int unsigned DescW = $clog2(MaxWindows);

  typedef logic [GroupSamples-1:0][PixW-1:0] word_t;

  // A read of four rows must touch four row banks, also across the wrap
  if ((LumaRingRows % RowBanks != 0) || (RingB && (ChromaRingRows % RowBanks != 0))) begin : g_rows_check
    $error("ring rows must be a multiple of the row banks");
  end

  function automatic logic [SlotW-1:0] wrap(input logic [SlotW:0] value);
    return (value >= (SlotW + 1)'(Slots)) ? SlotW'(value - (SlotW + 1)'(Slots)) : SlotW'(value);
  endfunction

  // Slot bank and position inside it. With a power-of-two bank count these
  // are bit fields of the slot, otherwise constant tables over the slot number.
  localparam bit BanksPow2 = (SlotBanks & (SlotBanks - 1)) == 0;

  function automatic logic [SlotBankW-1:0] slot_bank(input logic [SlotW-1:0] slot);
    logic [SlotBankW-1:0] bank;
    bank = '0;
    if (BanksPow2) begin
      bank = SlotBankW'(slot & SlotW'(SlotBanks - 1));
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot == SlotW'(s)) begin
          bank = SlotBankW'(s % SlotBanks);
        end
      end
    end
    return bank;
  endfunction

  function automatic logic [IndexW-1:0] slot_index(input logic [SlotW-1:0] slot);
    logic [IndexW-1:0] index;
    index = '0;
    if (BanksPow2) begin
      index = IndexW'(slot >> $clog2(SlotBanks));
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (slot == SlotW'(s)) begin
          index = IndexW'(s / SlotBanks);
        end
      end
    end
    return index;
  endfunction

  function automatic logic [SlotBankW-1:0] bank_plus(input logic [SlotBankW-1:0] bank,
                                                     input logic [SlotBankW-1:0] step);
    logic [SlotBankW:0] sum;
    sum = (SlotBankW + 1)'(bank) + (SlotBankW + 1)'(step);
    return (sum >= (SlotBankW + 1)'(SlotBanks)) ? SlotBankW'(sum - (SlotBankW + 1)'(SlotBanks)) :
        SlotBankW'(sum);
  endfunction

  // Ring rows of one plane, from a sum below twice their count
  function automatic logic [RingRowW-1:0] row_wrap(input logic [RingRowW:0] value,
                                                   input logic [RingRowW:0] rows);
    return (value >= rows) ? RingRowW'(value - rows) : RingRowW'(value);
  endfunction

  function automatic logic [RingRowW-1:0] row_moved(
      input logic [RingRowW-1:0] row, input row_move_t move, input logic [RingRowW:0] rows);
    logic signed [RingRowW+1:0] sum;
    sum = $signed({2'b00, row}) + (RingRowW + 2)'(move);
    if (sum < 0) begin
      sum = sum + $signed({1'b0, rows});
    end else if (sum >= $signed({1'b0, rows})) begin
      sum = sum - $signed({1'b0, rows});
    end
    return RingRowW'(sum);
  endfunction

  localparam logic [RingRowW:0] LumaCircle = (RingRowW + 1)'(LumaRingRows);
  localparam logic [RingRowW:0] ChromaCircle = (RingRowW + 1)'(ChromaRingRows);

  function automatic logic [BankAddrW-1:0] bank_addr(input logic [IndexW-1:0] index,
                                                     input logic [RingRowW-1:0] row);
    return BankAddrW'(32'(index) * RowsPerBank + 32'(row >> 2));
  endfunction

  // Window descriptors, oldest at the head
  win_desc_t [MaxWindows-1:0] desc_q;
  logic      [     DescW-1:0] head_q;
  logic      [       DescW:0] count_q;
  logic      [     SlotW-1:0] wr_ptr_q;
  logic      [     SlotW-1:0] used_q;
  logic      [     SlotW-1:0] fill_start_q;
  logic      [     SlotW-1:0] fill_count_q;
  logic      [     SlotW-1:0] fill_base_q;
  logic                       fill_reuse_q;
  row_move_t                  fill_move_q;
  row_move_t                  fill_chroma_move_q;
  logic      [  RingRowW-1:0] fill_row_q;
  logic      [  RingRowW-1:0] fill_chroma_row_q;
  logic      [  RingRowW-1:0] alloc_row;
  logic      [  RingRowW-1:0] alloc_chroma_row;
  win_desc_t                  head_desc;
  logic      [     SlotW-1:0] next_base;
  logic      [     SlotW-1:0] freed;
  logic                       do_release;

  assign head_desc = desc_q[head_q];
  assign do_release = release_i && (count_q != '0);

  // A reusing window moves the newest window's rows, a fresh one starts at ring row 0
  assign alloc_row = alloc_reuse_i ? row_moved(fill_row_q, alloc_move_i, LumaCircle) : '0;
  assign alloc_chroma_row = (RingB && alloc_reuse_i) ? row_moved(
      fill_chroma_row_q, alloc_chroma_move_i, ChromaCircle
  ) : '0;

  always_comb begin
    if (count_q > (DescW + 1)'(1)) begin
      next_base = desc_q[DescW'(head_q+1'b1)].base;
    end else if (alloc_valid_i) begin
      next_base = alloc_base_i;
    end else begin
      next_base = wr_ptr_q;
    end
    freed = wrap((SlotW + 1)'(next_base) + (SlotW + 1)'(Slots) - (SlotW + 1)'(head_desc.base));
    if (count_q == (DescW + 1)'(1) && !alloc_valid_i) begin
      freed = used_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q             <= '0;
      head_q             <= '0;
      count_q            <= '0;
      wr_ptr_q           <= '0;
      used_q             <= '0;
      fill_start_q       <= '0;
      fill_count_q       <= '0;
      fill_base_q        <= '0;
      fill_reuse_q       <= 1'b0;
      fill_move_q        <= '0;
      fill_chroma_move_q <= '0;
      fill_row_q         <= '0;
      fill_chroma_row_q  <= '0;
    end else if (clear_i) begin
      head_q             <= '0;
      count_q            <= '0;
      wr_ptr_q           <= '0;
      used_q             <= '0;
      fill_start_q       <= '0;
      fill_count_q       <= '0;
      fill_base_q        <= '0;
      fill_reuse_q       <= 1'b0;
      fill_move_q        <= '0;
      fill_chroma_move_q <= '0;
      fill_row_q         <= '0;
      fill_chroma_row_q  <= '0;
    end else begin
      if (alloc_valid_i) begin
        desc_q[DescW'(head_q+count_q[DescW-1:0])] <= '{
            base: alloc_base_i,
            phase: alloc_phase_i,
            row: alloc_row,
            chroma_row: alloc_chroma_row
        };
        wr_ptr_q <= wrap((SlotW + 1)'(wr_ptr_q) + (SlotW + 1)'(alloc_count_i));
        fill_start_q <= wr_ptr_q;
        fill_count_q <= alloc_count_i;
        fill_base_q <= alloc_base_i;
        fill_reuse_q <= alloc_reuse_i;
        fill_move_q <= alloc_move_i;
        fill_chroma_move_q <= alloc_chroma_move_i;
        fill_row_q <= alloc_row;
        fill_chroma_row_q <= alloc_chroma_row;
      end
      if (do_release) begin
        head_q <= DescW'(head_q + 1'b1);
      end
      count_q <= count_q + (DescW + 1)'(alloc_valid_i) - (DescW + 1)'(do_release);
      used_q  <= used_q + (alloc_valid_i ? alloc_count_i : '0) - (do_release ? freed : '0);
    end
  end

  assign wr_ptr_o = wr_ptr_q;
  assign free_o = SlotW'(Slots) - used_q;
  assign newest_valid_o = (count_q != '0);
  assign newest_base_o = desc_q[DescW'(head_q+count_q[DescW-1:0]-1'b1)].base;
  assign windows_o = 3'(count_q);

  // Writes come with window rows and go to the ring rows of the newest window
  ring_wr_t push;

  always_comb begin
    push = wr_i;
    if (32'(wr_i.row) < WindowRows) begin
      push.row = row_wrap((RingRowW + 1)'(fill_row_q) + (RingRowW + 1)'(wr_i.row), LumaCircle);
    end else begin
      push.row = RingRowW'(LumaRingRows) + row_wrap(
        (RingRowW + 1)'(fill_chroma_row_q) + (RingRowW + 1)'(wr_i.row) -
          (RingRowW + 1)'(WindowRows),
        ChromaCircle
      );
    end
  end

`ifndef SYNTHESIS
  logic [SlotBanks-1:0][RingRowW-1:0] pop_window_row;
  logic [SlotBanks-1:0]               pop_chroma;
`endif

  // One write queue per slot bank, so a write waits only for its own bank
  logic     [SlotBanks-1:0]                           q_valid;
  logic     [SlotBanks-1:0]                           q_ready;
  logic     [SlotBanks-1:0]                           q_pop;
  ring_wr_t [SlotBanks-1:0]                           q_head;
  logic     [SlotBanks-1:0][$clog2(QueueDepth+1)-1:0] q_count;

  for (genvar sb = 0; sb < SlotBanks; sb++) begin : g_queue
    alr_fifo #(
        .Width($bits(ring_wr_t)),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(wr_valid_i && (slot_bank(wr_i.slot) == SlotBankW'(sb))),
        .push_ready_o(q_ready[sb]),
        .push_data_i (push),
        .pop_valid_o (q_valid[sb]),
        .pop_ready_i (q_pop[sb]),
        .pop_data_o  (q_head[sb]),
        .count_o     (q_count[sb])
    );
  end

  assign wr_ready_o = q_ready[slot_bank(wr_i.slot)];
  assign idle_o = (q_valid == '0);

  logic unused_count;
  assign unused_count = ^q_count;

  // Read request into bank addresses
  logic [          7:0]                              col;
  logic [          4:0]                              first_off;
  logic [          2:0]                              sub;
  logic [    SlotW-1:0]                              first_slot;
  logic [SlotBankW-1:0]                              first_bank;
  logic [   IndexW-1:0]                              first_index;
  logic [          1:0]                              first_row;
  logic [ RingRowW-1:0]                              first_local;
  logic [ RingRowW-1:0]                              plane_base;
  logic [   RingRowW:0]                              plane_rows;
  logic [          2:0]                              limit;
  logic [          4:0]                              last_off;
  logic [   RingRowW:0]                              window_rows;
  logic [SlotBanks-1:0][RowBanks-1:0]                rd_act;
  logic [SlotBanks-1:0][RowBanks-1:0][BankAddrW-1:0] rd_addr;
  logic [ RowBanks-1:0][RingRowW-1:0]                rd_row;
  logic [ReadSlots-1:0][ReadRows-1:0]                in_window;

  always_comb begin
    if (RingB && rd_chroma_i) begin
      col = 8'(head_desc.phase[2:1]) + 8'(rd_x_i);
      first_off = 5'(col >> 2);
      sub = {1'b0, col[1:0]};
      // Chroma rows past 63 lie outside every window, so the sum stays below three circles
      first_local = row_wrap(
        (RingRowW + 1)'(row_wrap(
          (RingRowW + 1)'(head_desc.chroma_row) + (RingRowW + 1)'(rd_y_i[5:0]), ChromaCircle
        )),
        ChromaCircle
      );
      plane_base = RingRowW'(LumaRingRows);
      plane_rows = ChromaCircle;
      limit = 3'd7;
      last_off = 5'((32'(head_desc.phase[2:1]) + WinWidth / 2 - 1) >> 2);
      window_rows = (RingRowW + 1)'(ChromaRows);
    end else begin
      col = 8'(head_desc.phase) + 8'(rd_x_i);
      first_off = 5'(col >> 3);
      sub = col[2:0];
      first_local = row_wrap(
        (RingRowW + 1)'(row_wrap(
          (RingRowW + 1)'(head_desc.row) + (RingRowW + 1)'(rd_y_i), LumaCircle
        )),
        LumaCircle
      );
      plane_base = '0;
      plane_rows = LumaCircle;
      limit = RingB ? 3'd4 : 3'd5;
      last_off = 5'((32'(head_desc.phase) + WinWidth - 1) >> 3);
      window_rows = (RingRowW + 1)'(WindowRows);
    end
    // The chroma rows start on a row bank, so the bank of a row is its local one
    first_row   = first_local[1:0];
    first_slot  = wrap((SlotW + 1)'(head_desc.base) + (SlotW + 1)'(first_off));
    first_bank  = slot_bank(first_slot);
    first_index = slot_index(first_slot);

    // Readers take whole segments, so a segment at the window's right or
    // bottom edge reaches slots and rows outside the window. We leave those
    // RAMs idle and return zero, because the rows may not have been written
    // since reset and alr_fme's zero taps would still carry unknown values.
    for (int k = 0; k < int'(ReadSlots); k++) begin
      for (int j = 0; j < int'(ReadRows); j++) begin
        in_window[k][j] = (32'(first_off) + k <= 32'(last_off)) &&
            (32'(rd_y_i) + j < 32'(window_rows));
      end
    end

    for (int rb = 0; rb < RowBanks; rb++) begin
      logic [1:0] j;
      j = 2'(rb) - first_row;
      rd_row[rb] = plane_base +
          row_wrap((RingRowW + 1)'(first_local) + (RingRowW + 1)'(j), plane_rows);
    end

    // Banks below the first one hold the next slots of the request, one
    // position further on
    for (int sb = 0; sb < SlotBanks; sb++) begin
      logic [SlotBankW:0] k;
      logic [ IndexW-1:0] index;
      if (SlotBankW'(sb) >= first_bank) begin
        k = (SlotBankW + 1)'(sb) - (SlotBankW + 1)'(first_bank);
        index = first_index;
      end else begin
        k = (SlotBankW + 1)'(sb + SlotBanks) - (SlotBankW + 1)'(first_bank);
        index = (first_index == IndexW'(SlotsPerBank - 1)) ? '0 : first_index + 1'b1;
      end
      for (int rb = 0; rb < RowBanks; rb++) begin
        logic [1:0] j;
        logic       needed;
        j = 2'(rb) - first_row;
        needed = (k < (SlotBankW + 1)'(limit)) && (RingB || (j == 2'd0));
        rd_act[sb][rb] = rd_valid_i && needed && in_window[int'(k)%ReadSlots][int'(j)%ReadRows];
        rd_addr[sb][rb] = bank_addr(index, rd_row[rb]);
      end
    end
  end

  // Each queue head goes to its RAM when the reader leaves that RAM alone.
  // Ring A reads one row bank at a time, so row banks 0 and 2 of a slot bank
  // share one RAM and row banks 1 and 3 another. A reader that steps down the
  // rows still leaves every RAM free in every other cycle.
  always_comb begin
    for (int sb = 0; sb < SlotBanks; sb++) begin
      logic [1:0] row_bank;
      row_bank  = q_head[sb].row[1:0];
      q_pop[sb] = q_valid[sb] && !rd_act[sb][row_bank] && (RingB || !rd_act[sb][row_bank^2'd2]);
    end
  end

  // Banks
  word_t [SlotBanks-1:0][RowBanks-1:0] bank_rdata;

  for (genvar sb = 0; sb < SlotBanks; sb++) begin : g_slot_bank
    logic [BankAddrW-1:0] wr_addr;
    assign wr_addr = bank_addr(slot_index(q_head[sb].slot), q_head[sb].row);

    if (RingB) begin : g_row_banks
      for (genvar rb = 0; rb < RowBanks; rb++) begin : g_row_bank
        logic write_here;
        assign write_here = q_pop[sb] && (q_head[sb].row[1:0] == 2'(rb));
        alr_ram_sp #(
            .Width(WordW),
            .Depth(BankDepth)
        ) u_bank (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (rd_act[sb][rb] || write_here),
            .we_i   (write_here),
            .addr_i (write_here ? wr_addr : rd_addr[sb][rb]),
            .wdata_i(q_head[sb].data),
            .rdata_o(bank_rdata[sb][rb])
        );
      end
    end else begin : g_paired_banks
      for (genvar parity = 0; parity < 2; parity++) begin : g_pair
        logic  [        1:0] read_bank;
        logic                read_here;
        logic                write_here;
        logic  [BankAddrW:0] read_word;
        logic  [BankAddrW:0] write_word;
        word_t               rdata;
        assign read_bank  = {first_row[1], 1'(parity)};
        assign read_word  = {rd_addr[sb][read_bank], read_bank[1]};
        assign write_word = {wr_addr, q_head[sb].row[1]};
        assign read_here  = rd_act[sb][read_bank];
        assign write_here = q_pop[sb] && (q_head[sb].row[0] == 1'(parity));
        alr_ram_sp #(
            .Width(WordW),
            .Depth(2 * BankDepth)
        ) u_bank (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (read_here || write_here),
            .we_i   (write_here),
            .addr_i (write_here ? write_word : read_word),
            .wdata_i(q_head[sb].data),
            .rdata_o(rdata)
        );
        assign bank_rdata[sb][parity]   = rdata;
        assign bank_rdata[sb][parity+2] = rdata;
      end
    end

    // Writes land in the newest window: in any of its rows in its new slots,
    // and only in the rows it adds in the slots it shares with the window before
    logic      [   SlotW-1:0] fill_offset;
    logic      [   SlotW-1:0] reused_count;
    logic                     write_chroma;
    logic      [RingRowW-1:0] window_row;
    logic                     in_rows;
    logic                     new_row;
    row_move_t                move;

    assign fill_offset = wrap(
        (SlotW + 1)'(q_head[sb].slot) + (SlotW + 1)'(Slots) - (SlotW + 1)'(fill_base_q)
    );
    assign reused_count = wrap(
        (SlotW + 1)'(fill_start_q) + (SlotW + 1)'(Slots) - (SlotW + 1)'(fill_base_q)
    );
    assign write_chroma = RingB && (32'(q_head[sb].row) >= LumaRingRows);
    assign move = write_chroma ? fill_chroma_move_q : fill_move_q;

    always_comb begin
      int rows;
      if (write_chroma) begin
        rows = int'(ChromaRows);
        window_row = row_wrap(
          (RingRowW + 1)'(q_head[sb].row) + ChromaCircle -
                              (RingRowW + 1)'(LumaRingRows) - (RingRowW + 1)'(fill_chroma_row_q),
          ChromaCircle
        );
      end else begin
        rows = int'(WindowRows);
        window_row = row_wrap((RingRowW + 1)'(q_head[sb].row) + LumaCircle -
                              (RingRowW + 1)'(fill_row_q), LumaCircle);
      end
      in_rows = (int'(window_row) < rows);
      new_row = fill_reuse_q && (((move > 0) && (int'(window_row) + int'(move) >= rows)) ||
                                 ((move < 0) && (int'(window_row) < -int'(move))));
    end

    `ALR_ASSERT(write_in_fill_run,
                q_pop[sb] |-> in_rows &&
                (fill_offset < reused_count + fill_count_q) &&
                ((fill_offset >= reused_count) || new_row))

`ifndef SYNTHESIS
    assign pop_window_row[sb] = window_row;
    assign pop_chroma[sb] = write_chroma;
`endif
  end

  // Gather the words of the request in slot and row order
  logic                               rd_valid_q;
  logic [SlotBankW-1:0]               first_sb_q;
  logic [          1:0]               first_rb_q;
  logic [          2:0]               sub_q;
  logic                               chroma_q;
  logic                               cr_q;
  logic [ReadSlots-1:0][ReadRows-1:0] in_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      first_sb_q  <= '0;
      first_rb_q  <= '0;
      sub_q       <= '0;
      chroma_q    <= 1'b0;
      cr_q        <= 1'b0;
      in_window_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_i && !clear_i;
      if (rd_valid_i) begin
        first_sb_q  <= first_bank;
        first_rb_q  <= first_row[1:0];
        sub_q       <= sub;
        chroma_q    <= RingB && rd_chroma_i;
        cr_q        <= rd_cr_i;
        in_window_q <= in_window;
      end
    end
  end

  word_t [ReadSlots-1:0][ReadRows-1:0] words;

  always_comb begin
    for (int k = 0; k < ReadSlots; k++) begin
      for (int j = 0; j < ReadRows; j++) begin
        words[k][j] = '0;
        for (int sb = 0; sb < SlotBanks; sb++) begin
          if (in_window_q[k][j] && (bank_plus(first_sb_q, SlotBankW'(k)) == SlotBankW'(sb))) begin
            words[k][j] = bank_rdata[sb][2'(first_rb_q+2'(j))];
          end
        end
      end
    end
  end

  logic [OutW-1:0] seg;

  if (RingB) begin : g_ring_b
    ringb_seg_t seg_b;
    always_comb begin
      for (int j = 0; j < RingBRows; j++) begin
        logic [4*GroupSamples-1:0][PixW-1:0] luma;
        logic [           7*4-1:0][PixW-1:0] chroma;
        for (int k = 0; k < 4; k++) begin
          for (int i = 0; i < GroupSamples; i++) begin
            luma[k*GroupSamples+i] = words[k][j][i];
          end
        end
        for (int k = 0; k < 7; k++) begin
          for (int i = 0; i < 4; i++) begin
            chroma[k*4+i] = words[k][j][2*i+int'(cr_q)];
          end
        end
        for (int i = 0; i < RingBSegWidth; i++) begin
          seg_b[j][i] = chroma_q ? chroma[int'(sub_q[1:0])+i] : luma[int'(sub_q)+i];
        end
      end
    end
    assign seg = seg_b;
  end else begin : g_ring_a
    ringa_seg_t seg_a;
    always_comb begin
      logic [5*GroupSamples-1:0][PixW-1:0] luma;
      for (int k = 0; k < 5; k++) begin
        for (int i = 0; i < GroupSamples; i++) begin
          luma[k*GroupSamples+i] = words[k][0][i];
        end
      end
      for (int i = 0; i < ImeSegWidth; i++) begin
        seg_a[i] = luma[int'(sub_q)+i];
      end
    end
    assign seg = seg_a;

    // Ring A holds luma only
    logic unused_chroma;
    assign unused_chroma = ^{chroma_q, cr_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_o <= 1'b0;
      data_o       <= '0;
    end else begin
      data_valid_o <= rd_valid_q && !clear_i;
      if (rd_valid_q) begin
        data_o <= seg;
      end
    end
  end

`ifndef SYNTHESIS
  // Window check of every RAM read. Each entry is tagged with the chain of
  // windows that wrote it (a fresh window and the windows that reuse it one
  // after another) and with its picture row counted from the chain's first
  // window. A read must find the tag of the oldest window's own row. Chains
  // that never got a write are those of IDR pictures, whose reads are left
  // undefined, so they are not checked.
  int unsigned tag_chain_q  [  2**SlotW] [2**RingRowW];
  int          tag_row_q    [  2**SlotW] [2**RingRowW];
  int unsigned chain_q;
  int          luma_pos_q;
  int          chroma_pos_q;
  int unsigned desc_chain_q [MaxWindows];
  int          desc_luma_q  [MaxWindows];
  int          desc_chroma_q[MaxWindows];
  logic        filled_q     [       256];
  logic        read_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 2 ** SlotW; s++) begin
        for (int r = 0; r < 2 ** RingRowW; r++) begin
          tag_chain_q[s][r] <= 0;
          tag_row_q[s][r]   <= 0;
        end
      end
      for (int c = 0; c < 256; c++) begin
        filled_q[c] <= 1'b0;
      end
      chain_q      <= 0;
      luma_pos_q   <= 0;
      chroma_pos_q <= 0;
    end else begin
      if (alloc_valid_i && !clear_i) begin
        int unsigned chain;
        int luma;
        int chroma;
        chain  = alloc_reuse_i ? chain_q : chain_q + 1;
        luma   = alloc_reuse_i ? luma_pos_q + int'(alloc_move_i) : 0;
        chroma = alloc_reuse_i ? chroma_pos_q + int'(alloc_chroma_move_i) : 0;
        chain_q <= chain;
        luma_pos_q <= luma;
        chroma_pos_q <= chroma;
        desc_chain_q[DescW'(head_q+count_q[DescW-1:0])] <= chain;
        desc_luma_q[DescW'(head_q+count_q[DescW-1:0])] <= luma;
        desc_chroma_q[DescW'(head_q+count_q[DescW-1:0])] <= chroma;
        if (!alloc_reuse_i) begin
          filled_q[8'(chain)] <= 1'b0;
        end
      end
      for (int sb = 0; sb < int'(SlotBanks); sb++) begin
        if (q_pop[sb]) begin
          filled_q[8'(chain_q)] <= 1'b1;
          tag_chain_q[q_head[sb].slot][q_head[sb].row] <= chain_q;
          tag_row_q[q_head[sb].slot][q_head[sb].row] <=
              (pop_chroma[sb] ? chroma_pos_q : luma_pos_q) + int'(pop_window_row[sb]);
        end
      end
    end
  end

  always_comb begin
    read_current = 1'b1;
    for (int sb = 0; sb < int'(SlotBanks); sb++) begin
      logic [SlotBankW:0] k;
      logic [  SlotW-1:0] slot;
      k = (SlotBankW'(sb) >= first_bank) ? (SlotBankW + 1)'(sb) - (SlotBankW + 1)'(first_bank) :
          (SlotBankW + 1)'(sb + SlotBanks) - (SlotBankW + 1)'(first_bank);
      slot = wrap((SlotW + 1)'(first_slot) + (SlotW + 1)'(k));
      for (int rb = 0; rb < RowBanks; rb++) begin
        int row;
        row = ((RingB && rd_chroma_i) ? desc_chroma_q[head_q] : desc_luma_q[head_q]) +
            int'(rd_y_i) + int'(2'(2'(rb) - first_row));
        if (rd_act[sb][rb] && filled_q[8'(desc_chain_q[head_q])]) begin
          if ((tag_chain_q[slot][rd_row[rb]] != desc_chain_q[head_q]) ||
              (tag_row_q[slot][rd_row[rb]] != row)) begin
            read_current = 1'b0;
          end
        end
      end
    end
  end

  `ALR_ASSERT(read_current_window, read_current)
`endif

  `ALR_ASSERT(write_row_range, wr_valid_i |-> (wr_i.row < RingRowW'(RowsPerSlot)))
  `ALR_ASSERT(write_slot_range, wr_valid_i |-> (wr_i.slot < SlotW'(Slots)))
  `ALR_ASSERT(alloc_fits, alloc_valid_i |-> (alloc_count_i < free_o))
  `ALR_ASSERT(alloc_has_room, alloc_valid_i |-> (count_q < (DescW + 1)'(MaxWindows)))
  `ALR_ASSERT(
      alloc_rows_fit,
      alloc_valid_i && alloc_reuse_i |-> (count_q != '0) && (count_q <= (DescW + 1)'(LaterWindows)) && (alloc_move_i <= row_move_t'(MaxMove)) && (alloc_move_i >= -row_move_t'(MaxMove)) && (alloc_chroma_move_i <= row_move_t'(MaxMove / 2)) && (alloc_chroma_move_i >= -row_move_t'(MaxMove / 2)))
  `ALR_ASSERT(read_needs_window, rd_valid_i |-> (count_q != '0))
  `ALR_ASSERT(release_needs_window, release_i |-> (count_q != '0))
  `ALR_ASSERT(never_full, used_q < SlotW'(Slots))
  `ALR_COVER(cover_write_blocked, (q_valid & ~q_pop) != '0)
  `ALR_COVER(cover_release_with_alloc, alloc_valid_i && do_release)

endmodule
