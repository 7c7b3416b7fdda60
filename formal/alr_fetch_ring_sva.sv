// Window ownership of a search ring: no write changes a sample that an
// unreleased window holds
module alr_fetch_ring_sva
  import alr_fetch_pkg::*;
#(
    parameter int unsigned Slots        = RingASlots,
    parameter int unsigned SlotBanks    = RingASlotBanks,
    parameter bit          RingB        = 1'b0,
    parameter int unsigned WindowRows   = 72,
    parameter int unsigned MaxMove      = RowMove,
    parameter int unsigned LaterWindows = RingALaterWindows
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               clear_i,
    input logic                               alloc_valid_i,
    input logic      [             SlotW-1:0] alloc_base_i,
    input logic      [             SlotW-1:0] alloc_count_i,
    input logic                               alloc_reuse_i,
    input row_move_t                          alloc_move_i,
    input row_move_t                          alloc_chroma_move_i,
    input logic      [          RingRowW-1:0] fill_row_q,
    input logic      [          RingRowW-1:0] fill_chroma_row_q,
    input logic      [             SlotW-1:0] wr_ptr_o,
    input logic      [             SlotW-1:0] used_q,
    input win_desc_t [        MaxWindows-1:0] desc_q,
    input logic      [$clog2(MaxWindows)-1:0] head_q,
    input logic      [  $clog2(MaxWindows):0] count_q,
    input logic                               release_i,
    input logic      [         SlotBanks-1:0] q_pop,
    input ring_wr_t  [         SlotBanks-1:0] q_head
);

  localparam int unsigned DescW = $clog2(MaxWindows);
  localparam int unsigned ChromaRows = WindowRows / 2;
  localparam int unsigned LumaRingRows = WindowRows + LaterWindows * MaxMove;
  localparam int unsigned ChromaRingRows = ChromaRows + LaterWindows * MaxMove / 2;
  // Row positions in the picture, relative to the first window of a chain of
  // reusing windows and kept modulo 2^PosW, which is more than twice a circle
  localparam int unsigned PosW = 10;

  typedef logic [PosW-1:0] rowpos_t;
  typedef logic [RingRowW:0] wide_row_t;

  localparam wide_row_t LumaCircle = wide_row_t'(LumaRingRows);
  localparam wide_row_t ChromaCircle = wide_row_t'(ChromaRingRows);
  localparam wide_row_t LumaWindow = wide_row_t'(WindowRows);
  localparam wide_row_t ChromaWindow = wide_row_t'(ChromaRows);

  // Distance from one slot to another going forward around the ring
  function automatic logic [SlotW-1:0] ahead(input logic [SlotW-1:0] from,
                                             input logic [SlotW-1:0] to);
    logic [SlotW:0] sum;
    sum = (SlotW + 1)'(to) + (SlotW + 1)'(Slots) - (SlotW + 1)'(from);
    return (sum >= (SlotW + 1)'(Slots)) ? SlotW'(sum - (SlotW + 1)'(Slots)) : SlotW'(sum);
  endfunction

  function automatic logic [SlotW-1:0] wrap(input logic [SlotW:0] value);
    return (value >= (SlotW + 1)'(Slots)) ? SlotW'(value - (SlotW + 1)'(Slots)) : SlotW'(value);
  endfunction

  // Ring row of a plane moved by a signed step, and the distance between two rows
  function automatic logic [RingRowW-1:0] row_moved(input logic [RingRowW-1:0] row,
                                                    input row_move_t move, input wide_row_t rows);
    logic signed [RingRowW+1:0] sum;
    sum = $signed({2'b00, row}) + (RingRowW + 2)'(move);
    if (sum < 0) sum = sum + $signed({1'b0, rows});
    else if (sum >= $signed({1'b0, rows})) sum = sum - $signed({1'b0, rows});
    return RingRowW'(sum);
  endfunction

  function automatic wide_row_t row_ahead(input wide_row_t from, input wide_row_t to,
                                          input wide_row_t rows);
    return (to >= from) ? to - from : to + rows - from;
  endfunction

  function automatic logic in_run(input logic [SlotW-1:0] slot, input logic [SlotW-1:0] first,
                                  input logic [SlotW-1:0] stop);
    return ahead(first, slot) < ahead(first, stop);
  endfunction

  // Live windows as the ring's ports announce them, oldest at the head. A
  // window spans from its base to the write pointer after its allocation.
  logic    [MaxWindows-1:0][   SlotW-1:0] base_q;
  logic    [MaxWindows-1:0][   SlotW-1:0] stop_q;
  logic    [MaxWindows-1:0]               reused_q;
  logic    [MaxWindows-1:0][RingRowW-1:0] row_q;
  logic    [MaxWindows-1:0][RingRowW-1:0] chroma_row_q;
  rowpos_t [MaxWindows-1:0]               pos_q;
  rowpos_t [MaxWindows-1:0]               chroma_pos_q;
  logic    [     DescW-1:0]               last;
  logic    [     DescW-1:0]               mirror_head_q;
  logic    [       DescW:0]               mirror_count_q;
  logic    [     SlotW-1:0]               alloc_stop;
  logic    [     SlotW-1:0]               fill_start_q;
  logic                                   do_release;

  assign do_release = release_i && (mirror_count_q != '0);
  assign last = DescW'(mirror_head_q + mirror_count_q[DescW-1:0] - 1'b1);
  assign alloc_stop = wrap((SlotW + 1)'(wr_ptr_o) + (SlotW + 1)'(alloc_count_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      stop_q <= '0;
      reused_q <= '0;
      row_q <= '0;
      chroma_row_q <= '0;
      pos_q <= '0;
      chroma_pos_q <= '0;
      fill_start_q <= '0;
      mirror_head_q <= '0;
      mirror_count_q <= '0;
    end else if (clear_i) begin
      mirror_head_q  <= '0;
      mirror_count_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        base_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_base_i;
        stop_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_stop;
        reused_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_reuse_i;
        row_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_reuse_i ? row_moved(
            row_q[last], alloc_move_i, LumaCircle
        ) : '0;
        chroma_row_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <=
            (RingB && alloc_reuse_i) ?
            row_moved(
            chroma_row_q[last], alloc_chroma_move_i, ChromaCircle
        ) : '0;
        pos_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <=
            alloc_reuse_i ? pos_q[last] + rowpos_t'(alloc_move_i) : '0;
        chroma_pos_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <=
            alloc_reuse_i ? chroma_pos_q[last] + rowpos_t'(alloc_chroma_move_i) : '0;
        fill_start_q <= wr_ptr_o;
      end
      if (do_release) begin
        mirror_head_q <= DescW'(mirror_head_q + 1'b1);
      end
      mirror_count_q <= mirror_count_q + (DescW + 1)'(alloc_valid_i) - (DescW + 1)'(do_release);
    end
  end

  // Slots that live windows hold, apart from the newest window's fill run
  logic [Slots-1:0] owned_q;
  logic [Slots-1:0] fill_mask_q;
  logic [Slots-1:0] alloc_mask;
  logic [Slots-1:0] release_mask;
  logic [SlotW-1:0] head_base;
  logic [SlotW-1:0] head_stop;

  assign head_base = base_q[mirror_head_q];
  assign head_stop = (mirror_count_q > (DescW + 1)'(1)) ? base_q[DescW'(mirror_head_q+1'b1)] :
                     alloc_valid_i ? alloc_base_i : stop_q[mirror_head_q];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      alloc_mask[s]   = in_run(SlotW'(s), wr_ptr_o, alloc_stop);
      release_mask[s] = in_run(SlotW'(s), head_base, head_stop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      fill_mask_q <= '0;
    end else if (clear_i) begin
      owned_q     <= '0;
      fill_mask_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        owned_q     <= (owned_q | fill_mask_q) & ~(do_release ? release_mask : '0);
        fill_mask_q <= alloc_mask;
      end else if (do_release) begin
        owned_q <= owned_q & ~release_mask;
        if (mirror_count_q == (DescW + 1)'(1)) begin
          fill_mask_q <= '0;
        end
      end
    end
  end

  function automatic logic has_slot(input logic [Slots-1:0] mask, input logic [SlotW-1:0] slot);
    logic found;
    found = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      found |= mask[s] && (slot == SlotW'(s));
    end
    return found;
  endfunction

  // Ring row inside the rows of a window, in its luma or its chroma circle
  function automatic logic in_rows(input logic [RingRowW-1:0] row,
                                   input logic [RingRowW-1:0] luma_row,
                                   input logic [RingRowW-1:0] chroma_row);
    wide_row_t wide;
    wide = wide_row_t'(row);
    if (wide < LumaCircle) begin
      return row_ahead(wide_row_t'(luma_row), wide, LumaCircle) < LumaWindow;
    end
    return RingB && (wide < LumaCircle + ChromaCircle) && (row_ahead(
        wide_row_t'(chroma_row), wide - LumaCircle, ChromaCircle
    ) < ChromaWindow);
  endfunction

  // A write lands in the rows of the newest window. In its new slots no older
  // window may hold the slot, and an older window that holds one of its
  // shared slots in the same ring row must be one of its chain. The rows of a
  // chain are bounded below, which makes such a write rewrite the same
  // picture row (Formal proofs document).
  function automatic logic write_ok(input logic [SlotW-1:0] slot, input logic [RingRowW-1:0] row);
    logic ok;
    logic chained;
    ok = (mirror_count_q != '0) && in_run(slot, base_q[last], wr_ptr_o) &&
        in_rows(row, row_q[last], chroma_row_q[last]);
    if (has_slot(fill_mask_q, slot)) begin
      ok &= !has_slot(owned_q, slot);
    end
    chained = 1'b1;
    for (int k = MaxWindows - 1; k >= 0; k--) begin
      logic [DescW-1:0] index;
      index = DescW'(mirror_head_q + DescW'(k));
      if ((DescW + 1)'(k) + 1'b1 < mirror_count_q) begin
        chained &= reused_q[DescW'(index+1'b1)];
        if (in_run(
                slot, base_q[index], stop_q[index]
            ) && in_rows(
                row, row_q[index], chroma_row_q[index]
            )) begin
          ok &= chained;
        end
      end
    end
    return ok;
  endfunction

  logic [SlotBanks-1:0] bank_safe;

  always_comb begin
    for (int sb = 0; sb < SlotBanks; sb++) begin
      bank_safe[sb] = !q_pop[sb] || write_ok(q_head[sb].slot, q_head[sb].row);
    end
  end

  // Rows of a chain: each reusing window moved by at most MaxMove rows from the
  // one before, and was allocated with at most LaterWindows windows in the ring.
  // So every older window of the newest window's chain lies at most
  // LaterWindows moves away from it, in picture rows and in ring rows.
  logic rows_ok;

  always_comb begin
    logic chained;
    rows_ok = 1'b1;
    chained = 1'b1;
    for (int k = MaxWindows - 2; k >= 0; k--) begin
      logic    [DescW-1:0] index;
      rowpos_t             distance;
      rowpos_t             chroma_distance;
      rowpos_t             reach;
      index = DescW'(mirror_head_q + DescW'(k));
      distance = pos_q[last] - pos_q[index];
      chroma_distance = chroma_pos_q[last] - chroma_pos_q[index];
      reach = rowpos_t'(mirror_count_q - 1'b1 - (DescW + 1)'(k));
      if ((DescW + 1)'(k) + 1'b1 < mirror_count_q) begin
        chained &= reused_q[DescW'(index+1'b1)];
        if (chained) begin
          rows_ok &= ($signed(
              distance
          ) <= $signed(
              reach * rowpos_t'(MaxMove)
          )) && ($signed(
              distance
          ) >= -$signed(
              reach * rowpos_t'(MaxMove)
          ));
          rows_ok &= ($signed(
              chroma_distance
          ) <= $signed(
              reach * rowpos_t'(MaxMove / 2)
          )) && ($signed(
              chroma_distance
          ) >= -$signed(
              reach * rowpos_t'(MaxMove / 2)
          ));
          rows_ok &= row_q[last] == row_moved(row_q[index], row_move_t'(distance), LumaCircle);
          rows_ok &= !RingB || (chroma_row_q[last] == row_moved(
              chroma_row_q[index], row_move_t'(chroma_distance), ChromaCircle
          ));
        end
      end
    end

    // The newest fill starts at the newest window's base when it is fresh,
    // and where the window before it ends when it reuses
    if (mirror_count_q != '0) begin
      if (!reused_q[last]) begin
        rows_ok &= (fill_start_q == base_q[last]);
      end else if (mirror_count_q > (DescW + 1)'(1)) begin
        rows_ok &= (fill_start_q == stop_q[DescW'(last-1'b1)]);
      end
    end

    for (int k = 0; k < MaxWindows; k++) begin
      logic    [DescW-1:0] index;
      logic    [DescW-1:0] prev;
      rowpos_t             step;
      rowpos_t             chroma_step;
      index = DescW'(mirror_head_q + DescW'(k));
      prev = DescW'(index - 1'b1);
      step = pos_q[index] - pos_q[prev];
      chroma_step = chroma_pos_q[index] - chroma_pos_q[prev];
      if ((DescW + 1)'(k) < mirror_count_q && reused_q[index]) begin
        rows_ok &= (k <= LaterWindows);
        if (k > 0) begin
          rows_ok &= ($signed(
              step
          ) <= $signed(
              rowpos_t'(MaxMove)
          )) && ($signed(
              step
          ) >= -$signed(
              rowpos_t'(MaxMove)
          ));
          rows_ok &= ($signed(
              chroma_step
          ) <= $signed(
              rowpos_t'(MaxMove / 2)
          )) && ($signed(
              chroma_step
          ) >= -$signed(
              rowpos_t'(MaxMove / 2)
          ));
          rows_ok &= row_q[index] == row_moved(row_q[prev], row_move_t'(step), LumaCircle);
          rows_ok &= !RingB || (chroma_row_q[index] == row_moved(
              chroma_row_q[prev], row_move_t'(chroma_step), ChromaCircle
          ));
        end
      end
    end
  end

  // The held slots are exactly the run from the oldest base to the write
  // pointer, and the ring's own count of used slots agrees
  logic [Slots-1:0] held_mask;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      held_mask[s] = (mirror_count_q != '0) && in_run(SlotW'(s), head_base, wr_ptr_o);
    end
  end

  logic [Slots-1:0] fill_run;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fill_run[s] = (mirror_count_q != '0) && in_run(SlotW'(s), fill_start_q, wr_ptr_o);
    end
  end

  ring_fill_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fill_mask_q == fill_run) && ((owned_q & fill_mask_q) == '0) &&
                   ((mirror_count_q == '0) ||
                    (ahead(
      base_q[last], fill_start_q
  ) <= ahead(
      base_q[last], wr_ptr_o
  ))));

  ring_held_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owned_q | fill_mask_q) == held_mask);

  ring_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   used_q == ((mirror_count_q == '0) ? '0 : ahead(
      head_base, wr_ptr_o
  )));

  ring_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_ptr_o < SlotW'(Slots)) && (used_q < SlotW'(Slots)));

  // The mirror agrees with the ring's own descriptors, and live windows form
  // one chain from the oldest base to the write pointer
  logic                                chain_ok;
  logic [MaxWindows-1:0][   SlotW-1:0] desc_bases;
  logic [MaxWindows-1:0][RingRowW-1:0] desc_rows;
  logic [MaxWindows-1:0][RingRowW-1:0] desc_chroma_rows;

  always_comb begin
    for (int k = 0; k < MaxWindows; k++) begin
      desc_bases[k] = desc_q[k].base;
      desc_rows[k] = desc_q[k].row;
      desc_chroma_rows[k] = desc_q[k].chroma_row;
    end
  end

  always_comb begin
    chain_ok = 1'b1;
    for (int k = 0; k < MaxWindows; k++) begin
      logic [DescW-1:0] index;
      logic [DescW-1:0] next;
      index = DescW'(mirror_head_q + DescW'(k));
      next  = DescW'(index + 1'b1);
      if ((DescW + 1)'(k) < mirror_count_q) begin
        chain_ok &= (base_q[index] < SlotW'(Slots)) && (stop_q[index] < SlotW'(Slots));
        chain_ok &= ahead(head_base, base_q[index]) <= ahead(head_base, stop_q[index]);
        chain_ok &= (wide_row_t'(row_q[index]) < LumaCircle) &&
            (RingB ? (wide_row_t'(chroma_row_q[index]) < ChromaCircle) :
                     (chroma_row_q[index] == '0));
        if ((DescW + 1)'(k) == mirror_count_q - 1'b1) begin
          chain_ok &= (stop_q[index] == wr_ptr_o);
        end else begin
          // A fresh window starts where the one before ends, a reusing one inside it
          if (reused_q[next]) begin
            chain_ok &= ahead(head_base, base_q[next]) < ahead(head_base, stop_q[index]);
          end else begin
            chain_ok &= (base_q[next] == stop_q[index]);
          end
          chain_ok &= ahead(head_base, base_q[index]) <= ahead(head_base, base_q[next]);
          chain_ok &= ahead(head_base, stop_q[index]) <= ahead(head_base, stop_q[next]);
        end
      end
    end
  end

  ring_mirror :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (mirror_head_q == head_q) && (mirror_count_q == count_q) &&
                   (count_q <= (DescW + 1)'(MaxWindows)) &&
                   (base_q == desc_bases) && (row_q == desc_rows) &&
                   (chroma_row_q == desc_chroma_rows) &&
                   ((count_q == '0) ||
                    ((fill_row_q == row_q[last]) && (fill_chroma_row_q == chroma_row_q[last]))));

  ring_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_ok);

  ring_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_ok);

  ring_no_evict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &bank_safe);


  ring_alloc_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !alloc_valid_i || ((alloc_mask & (owned_q | fill_mask_q)) == '0));

  ring_reuse_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  alloc_valid_i && (mirror_count_q >= (DescW + 1)'(LaterWindows)) &&
                  (alloc_base_i != wr_ptr_o));

  ring_rows_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (mirror_count_q == (DescW + 1)'(LaterWindows + 1)) && reused_q[last] &&
                  ((LaterWindows < 2) || reused_q[DescW'(last-1'b1)]) &&
                  (pos_q[last] != pos_q[DescW'(last-1'b1)]) && (q_pop != '0));

endmodule

bind alr_fetch_ring alr_fetch_ring_sva #(
    .Slots       (Slots),
    .SlotBanks   (SlotBanks),
    .RingB       (RingB),
    .WindowRows  (WindowRows),
    .MaxMove     (MaxMove),
    .LaterWindows(LaterWindows)
) u_ring_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .clear_i            (clear_i),
    .alloc_valid_i      (alloc_valid_i),
    .alloc_base_i       (alloc_base_i),
    .alloc_count_i      (alloc_count_i),
    .alloc_reuse_i      (alloc_reuse_i),
    .alloc_move_i       (alloc_move_i),
    .alloc_chroma_move_i(alloc_chroma_move_i),
    .fill_row_q         (fill_row_q),
    .fill_chroma_row_q  (fill_chroma_row_q),
    .wr_ptr_o           (wr_ptr_o),
    .used_q             (used_q),
    .desc_q             (desc_q),
    .head_q             (head_q),
    .count_q            (count_q),
    .release_i          (release_i),
    .q_pop              (q_pop),
    .q_head             (q_head)
);
