Merge and AMVP
==============

alr_mrg builds, for one PU at a time, the five-entry merge list and the
two-entry AMVP list exactly as a decoder does, and it picks the best skip
candidate from the SATDs that alr_fme returns for that list. It holds no
state between requests. alr_md gathers the neighbour motion, asks for the
lists and drives the engines, so alr_mrg sees only what the request carries.

The derivations are those of HEVC (ITU-T H.265, clauses 8.5.3.2.2 to
8.5.3.2.9, with 6.4.1 and 6.4.2 for availability) with the stream parameters
of this encoder: P slices only, one reference picture (refIdx 0, the
previous picture), five merge candidates, ``log2_parallel_merge_level`` 2 and
``slice_temporal_mvp_enabled_flag`` equal to ``tmvp_en`` in P pictures.
Because every candidate refers to the same picture, motion is compared by
vector alone.

Neighbours
----------

For a PU at (xPb, yPb) of size nPbW × nPbH, the spatial neighbours are the
4×4 blocks that cover these luma samples:

.. list-table::
   :header-rows: 1

   * - Name
     - Sample
   * - A0
     - (xPb − 1, yPb + nPbH)
   * - A1
     - (xPb − 1, yPb + nPbH − 1)
   * - B0
     - (xPb + nPbW, yPb − 1)
   * - B1
     - (xPb + nPbW − 1, yPb − 1)
   * - B2
     - (xPb − 1, yPb − 1)

alr_md marks a neighbour available when all of these hold:

* the sample is inside the picture;
* it lies in the current CU and that CU's PU 0 (only possible for PU 1), or it
  lies in a CU already coded: an earlier CU of this CTU in z-order, the left
  CTU, or a CTU of the row above (above-left, above or above-right);
* the block is inter or skip.

Samples below the CTU and in the CTU to the right are never coded yet. PU 0's
motion inside the current CU is its final motion after the fractional
refinement, because PU 1's lists are requested only after PU 0's final
vector and coding are fixed (Mode decision page). With a parallel merge level of 2
no neighbour outside the PU falls in the PU's own merge region, so that rule
never removes a candidate, and 8×8 CUs do not share one merge list.

Merge list
----------

The spatial candidates are taken in the order A1, B1, B0, A0, B2:

* A1 is dropped for PU 1 of N×2N, nL×2N and nR×2N;
* B1 is dropped for PU 1 of 2N×N, 2N×nU and 2N×nD, and when A1 is
  available with the same vector;
* B0 is dropped when B1 is available with the same vector;
* A0 is dropped when A1 is available with the same vector;
* B2 is dropped when A1 or B1 is available with the same vector, or when A0,
  A1, B0 and B1 all gave candidates.

The temporal candidate follows if TMVP is on and the list has fewer than five
entries. Then zero vectors fill the list to five entries. P slices have no
combined candidates.

Temporal candidate
------------------

The co-located picture is the reference picture, and its motion comes from
the six ``col`` entries of the CTU's ``ctu_info_t``: the 16×16 blocks (0, 0),
(1, 0), (0, 1), (1, 1) of the CTU and (2, 0), (2, 1) of the first column of
its right neighbour, each with its vector and an ``avail`` bit that is clear
outside the picture or where the block was intra.

The bottom-right sample (xPb + nPbW, yPb + nPbH) is tried first. It is used
only when it lies in the current CTU row, inside the picture width and height,
and its 16×16 block (in CTU-relative 16×16 units) has ``avail`` set. Otherwise
the centre sample (xPb + nPbW / 2, yPb + nPbH / 2) is tried the same way. If
neither block is available there is no temporal candidate.

The vector is taken without scaling. Both the current and the co-located
picture are one picture from their reference, so the scale factor of HEVC is
exactly 256 and the scaled vector equals the stored one.

AMVP list
---------

* A is the first of A0, A1 that is available, and B the first of B0, B1, B2.
* If neither A0 nor A1 is available, A takes the value of B.
* When A and B are both present and differ, the list is A, B.
* Otherwise the list is the one vector present (if any), then the temporal
  candidate (if TMVP is on and it exists), then zero vectors, cut to two.

Unlike merge, AMVP has no PU 1 exclusions, so PU 1 of an N×2N CU takes A1
from PU 0.

Skip check
----------

alr_md requests the merge list of the CU-sized PU, sends the five candidates
to alr_fme for a luma SATD over the CU, and forwards the five results in
index order. alr_mrg keeps the best usable one:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - usable
     - ``in_window`` set
   * - cost of candidate m
     - SATD_m + ((ime_lambda · min(m + 1, 4)) >> 4)
   * - best m*
     - lowest cost, lower index on equal cost
   * - first
     - lowest usable index, which the frame-bit guard's forced skip takes
       (Rate control document)
   * - AZB
     - m* exists and SATD_m* < AzbThr(q) · (S / 8)²

A candidate that is not usable keeps its index in the list, so the index of
m* is its place in the full list. AzbThr is given on the Mode decision page.

Motion in refreshed CTUs
------------------------

In a CTU of the refreshed area (Search window, Intra refresh), no merge or
AMVP entry may be used whose value depends on co-located motion outside the
area refreshed in the reference picture. A decoder that lost an earlier slice
can hold different motion there, and a vector derived from it would point
elsewhere and break the recovery. The lists themselves are always built
exactly as above, because the decoder builds them that way. Instead, the
entry that could differ is *blocked*: it keeps its index and is never chosen.

The refreshed area of the reference picture covers luma columns below
``32·refresh_col``. The centre sample of a PU always lies inside its own CTU
and is safe. The bottom-right sample is the one to watch, because the decoder
tries it first whenever it lies in the current CTU row and inside the
picture, and then takes the centre only if it finds that block unavailable.
Whether it does so, and which vector it finds, depends on the motion stored
there. A PU is *temporal-blocked* when all of these hold:

* refresh is active and the CTU has ``refresh_limited`` set,
* TMVP is on (``slice_temporal_mvp_enabled_flag`` of the P picture),
* the bottom-right sample (xPb + nPbW, yPb + nPbH) lies in the current CTU
  row and inside the picture width and height, as in the rule above,
* its picture column 32·ctu_x + xPb + nPbW is at least ``32·refresh_col``.

This happens only in CTU column ``refresh_col − 1``, for PUs that reach the
CTU's right edge and not its bottom edge. The availability of the
bottom-right block in our own reference does not matter. A decoder with
other motion there can find it available when we did not.

For a temporal-blocked PU, exactly one entry of each list is blocked:

.. list-table::
   :header-rows: 1

   * - List
     - Blocked entry
     - Why the others are safe
   * - merge
     - index ``numSpatial``, the number of spatial candidates (0 to 4)
     - Entries below it are spatial. With one reference picture every zero
       fill candidate is the vector (0, 0), so every entry after it is
       (0, 0) whether or not the decoder found a temporal candidate.
   * - AMVP
     - index ``numAmvpSpatial`` when it is below 2, where ``numAmvpSpatial``
       is 2 when A and B are both present and differ, 1 when one vector is
       present, and 0 otherwise
     - With two spatial vectors the temporal candidate is never derived.
       With one, entry 0 is spatial. With none, entry 1 is the zero vector
       either way.

alr_mrg adds the masks ``merge_block`` and ``amvp_block`` to every
``mrg_res_t``. The blocked entries are used as follows:

* Skip check. A blocked merge candidate is not usable, exactly like one with
  ``in_window`` clear. It keeps its index, and m* is the best of the others.
  When no other candidate is usable, skip and merge are not evaluated.
* Fractional refinement and PU coding (Mode decision, steps 4 and the cost
  C(v)). A blocked merge entry never matches v, so a point equal only to the
  blocked entry is costed and coded by AMVP. A blocked AMVP entry is never
  the predictor: the PU takes the other entry, that is predictor 1 (the zero
  vector) when entry 0 is blocked and predictor 0 when entry 1 is blocked,
  whatever the bits.

For example, a 32×32 CU at CTU column ``refresh_col − 1`` whose left
neighbour gives the only spatial merge candidate has the merge list A1, T,
(0, 0), (0, 0), (0, 0) with T the temporal candidate (or (0, 0) when our
co-located blocks are intra). Its bottom-right sample lies below the CTU, so
the centre is used and nothing is blocked. PU 0 of the same CU coded 2N×N
(32×16) has its bottom-right sample at (32, 16) of the CTU, in column
``32·refresh_col``. If A1 is again its only spatial candidate, merge index 1
and AMVP index 1 are blocked for that PU.

A directed test checks the rule from the decoder's side: a refresh sequence
whose co-located blocks just outside the refreshed area of the reference
picture hold large vectors, decoded once from the full stream and once with
the slices before the refresh start removed, with the refreshed area
compared between the two.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``cfg_i``
     - in
     - active configuration, for the refresh band (``slice_type``,
       ``refresh_width``, ``refresh_col``)
   * - ``req_valid_i``, ``req_i``
     - in
     - one ``mrg_req_t``: PU geometry, picture size, TMVP enable, the five
       neighbours and the six co-located entries
   * - ``res_valid_o``, ``res_o``
     - out
     - ``mrg_res_t`` (merge list, AMVP list, ``merge_block``,
       ``amvp_block``) exactly two cycles after the request
   * - ``skip_start_i``, ``skip_cfg_i``
     - in
     - one-cycle pulse that clears the skip check, and the check's
       ``ime_lambda`` and AZB limit AzbThr(q) · (S / 8)², held until the
       result
   * - ``skip_stat_valid_i``, ``skip_stat_i``
     - in
     - the alr_fme result of each candidate, in index order
   * - ``skip_done_o``, ``skip_res_o``
     - out
     - one pulse the cycle after the fifth result, with m*, usable and AZB

A new request may be made every cycle.
