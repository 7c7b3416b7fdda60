Integer motion search
=====================

alr_ime runs in S1. It does a full search of 65×33 integer points around the
CTU's predictor in the reference window held in search ring A, costs every PU
shape of the CTU at every point, and then fixes the CU split and the PartMode
of every CU. alr_md codes the CTU with that split in P pictures, and alr_fetch
keeps the 32×32 vector to build later predictors.

Everything below is exact: a model that follows this page matches the
``ime_res_t`` record of the unit bit for bit.

Search points
-------------

The window of the CTU starts at picture sample (``win_x``, ``win_y``) of the
CTU's ``ctu_info_t``. The CTU's top-left luma sample is (32·ctu_x, 32·ctu_y).
We take the search center from the window itself, so it always matches the
samples that fetch actually placed there::

    cx = win_x + 36 - 32 * ctu_x
    cy = win_y + 20 - 32 * ctu_y

Point (dx, dy), with −32 ≤ dx ≤ 32 and −16 ≤ dy ≤ 16, uses the reference block
whose top-left sample is window sample (36 + dx, 20 + dy). Its vector in
quarter samples is (4·(cx + dx), 4·(cy + dy)). When fetch places the window on
an unclamped integer predictor, (cx, cy) is that predictor.

In a CTU of the refreshed area (``refresh_limited`` set in ``ctu_info_t``,
Search window page) a point is left out when its 32×32 block, with the four
columns that interpolation reads to its right, reaches the refresh limit::

    win_x + 71 + dx >= refresh_limit_x

The test depends on dx alone, so whole columns of points drop out, from the
right. A left-out point changes no PU cost, whatever its SAD, and every PU
takes its best among the remaining points. The predictor clamp of the Search
window page keeps every point left of the limit in all but one case (refresh
column 1, CTU column 0), and even there the points with dx ≤ 16 remain, so
every PU always has a vector. Because the test uses the whole CTU, a PU
vector from alr_ime is also a valid centre for the fractional refinement of
any PU, with all its half and quarter points inside the limit.

Band CTUs (``in_refresh_band`` set) are searched like any other CTU of a P
picture, and their ``ctu_mv`` goes into later predictors as usual, although
alr_md codes them intra. A predictor only places the window and sets the
vector cost, so this never lets a refreshed CTU read past its limit.

The points are visited in a snake order over columns. Column k (0 to 64) has
dx = k − 32. In even columns dy runs from −16 up to 16, in odd columns from 16
down to −16. The point index is t = 33·k + j, where j counts the points inside
the column, so there are 2,145 points.

Sampled SAD
-----------

Only four samples of every 4×4 block of the CTU take part. Inside a block at
(4·bx, 4·by) the sampled positions (x, y) are:

.. list-table::
   :header-rows: 1

   * - Row y in the block
     - 0
     - 1
     - 2
     - 3
   * - Column x in the block
     - 0
     - 2
     - 1
     - 3

The 4×4 SAD at a point is the sum of the absolute differences src − ref over
these four samples, where src is the 10-bit source sample and ref is the window
sample at the same offset from the reference block's top-left. A 4×4 block that lies outside the
picture (32·ctu_x + 4·bx ≥ width or 32·ctu_y + 4·by ≥ height) has a SAD of
zero. Picture sizes are multiples of 8, so a block is always wholly inside or
wholly outside.

The SAD of a PU is the sum of the 4×4 SADs it covers. The unit keeps 145 PUs:

.. list-table::
   :header-rows: 1

   * - CU
     - Nodes
     - PUs (PU 0, PU 1)
   * - 8×8
     - 5 to 20
     - 2N×2N, 2N×N (8×4 top and bottom), N×2N (4×8 left and right)
   * - 16×16
     - 1 to 4
     - 2N×2N, 2N×N, N×2N, 2N×nU (16×4 and 16×12), 2N×nD (16×12 and 16×4),
       nL×2N (4×16 and 12×16), nR×2N (12×16 and 4×16)
   * - 32×32
     - 0
     - the same seven shapes at 32×32 (AMP strips of 8)

Node 0 is the 32×32 CU, nodes 1 to 4 the 16×16 CUs and nodes 5 to 20 the 8×8
CUs, each group in z-order. The AMP PUs are searched whether or not
``cfg.amp_en`` is set. That bit only decides whether the split choice may use
them.

Vector cost
-----------

The vector difference is mvd = mv − pmv, per component in quarter samples,
where pmv is the predictor of the CTU's ``ctu_info_t``. The bits of one
component v are those of HEVC's mvd binarization::

    bits(0) = 1
    bits(v) = 3 + 2 * floor(log2(|v|))      for v != 0

For integer vectors with pmv on the integer grid this gives 1, 7, 9, 9 and 11
bits for dx = 0, ±1, ±2, ±3 and ±4. The cost of a point is::

    B       = bits(mvd.x) + bits(mvd.y)
    mv_cost = (ime_lambda * B) >> 4

with ``ime_lambda`` from alr_rc (four fractional bits, see the rate control
page). The same mv_cost is added to the SAD of every PU at that point::

    cost = SAD_pu + mv_cost

Each PU keeps the smallest cost and its point. A later point replaces the best
only when its cost is strictly smaller, so of two equal costs the one earlier
in the snake order wins.

Split and PartMode
------------------

After the last point the unit decides bottom-up, using the best cost of each
PU and fixed bit estimates turned into cost with::

    bitcost(b) = (ime_lambda * b) >> 4

A CU is *outside* when its top-left sample lies outside the picture. It is
*crossing* when it is not outside but reaches past the right or bottom picture
edge. 8×8 CUs are never crossing.

PartMode bits (the bins of HEVC's part_mode binarization):

.. list-table::
   :header-rows: 1

   * - PartMode
     - 8×8 CU
     - 16×16 and 32×32, AMP off
     - 16×16 and 32×32, AMP on
   * - 2N×2N
     - 1
     - 1
     - 1
   * - 2N×N
     - 2
     - 2
     - 3
   * - N×2N
     - 2
     - 2
     - 3
   * - 2N×nU, 2N×nD, nL×2N, nR×2N
     - not allowed
     - not allowed
     - 4

The split flag bit s of a CU is 1 for a 16×16 or 32×32 CU that is neither
outside nor crossing, and 0 otherwise (8×8 CUs and crossing CUs code no flag).

For every CU that is not outside, the cost of each allowed PartMode p is::

    J(p) = best(PU 0 of p) + best(PU 1 of p) + bitcost(partbits(p) + s)

(2N×2N has PU 0 only). The CU's own choice is the smallest J(p), and on equal
cost the earlier of 2N×2N, 2N×N, N×2N, 2N×nU, 2N×nD, nL×2N, nR×2N wins. Its
cost is J_cu. For an 8×8 CU, J_node = J_cu.

For a 16×16 or 32×32 CU that is not outside::

    J_split = sum of J_node of its four children + bitcost(s)

where an outside child counts as 0. A crossing CU is always split. Otherwise
the CU is split when J_split < J_cu, so on equal cost it stays whole, and
J_node is the smaller of the two. The 32×32 decision uses the J_node of the
16×16 CUs.

Result
------

``ime_res_t`` is written as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``split32``
     - 1 when node 0 is split (always for a crossing CTU)
   * - ``split16[i]``
     - 1 when node 1 + i is split, 0 when it is outside
   * - ``part[n]``
     - the CU's own PartMode choice, whether or not the split uses node n,
       and ``Part2Nx2N`` when the node is outside
   * - ``pu_mv[n][0]``, ``pu_mv[n][1]``
     - the best vectors of PU 0 and PU 1 of that PartMode (PU 1 is zero for
       2N×2N, and both are zero when the node is outside)
   * - ``ctu_mv``
     - the best vector of the 32×32 2N×2N PU

Crossing CUs carry their own choice as well (from the masked SADs), even
though the split makes it unused.

In I pictures there is no search. The unit waits for the slot, writes an
all-zero record (no split, 2N×2N everywhere, zero vectors) and reports done.

Timing
------

alr_ime holds a reference array of 33 columns by 32 rows. It starts once the
first luma row of the source broadcast and alr_rc's record have arrived. It
first loads 32 rows of column 0, then every cycle either loads one window row
(shifting the array down or up, depending on the sweep direction) or, at the
turn between two columns, shifts the whole array one column left. Every step
after the fill is one search point, and the spare column always holds fresh
samples at a turn because each sweep has replaced all 32 rows. Ring A returns
a row two cycles after its request.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Start (first luma row and the rate-control record)
     - up to 8 after the slot pulse
   * - Fill of column 0, then one point per cycle
     - 32 + 2,144
   * - Ring latency, SAD tree, cost and compare
     - 14
   * - Split and PartMode decision
     - 16

The budget is 2,300 cycles per CTU. ``make test-unit-ime`` measured at most
2,218 cycles from the slot pulse to ``done`` over its CTUs, and its testbench
fails if any CTU takes more than 2,300. ``ringa_release`` pulses once per CTU
when the last window row has arrived, and in I pictures right after the slot
starts.
