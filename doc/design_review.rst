Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. A second review of the plan
followed. Each finding below was worked as a concrete case. The fix is part of
the Ambert-QEC interface specification, and the last column names the test or
run that covers it.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A core reset at window 100 restarts the tag counter, and the next
       experiment's window 0 reads a stale entry of window 96 (same tag) as a
       live defect. At power-up about one entry in eight matches by chance,
       and hot-history rows that this run never wrote underflow the counters.
     - high
     - Full clear pass of every tagged RAM after every core reset, with the
       instance held off until it ends. The tag counter is not reset by
       disable. A hot-history row is read only after the current experiment
       has written it, and rows from before round 0 count as zero, so the
       history needs no clear.
     - ``top.core_reset`` (reset under traffic, then a full experiment),
       ``top.init_random``, ``decoder.z_reset_d11``
   * - R2
     - Two defects in adjacent layers on lanes 0 and 1 report six fused edges
       each in growth round 2. Interleaving one report per lane per cycle
       drops the other edge than the canonical order does, so corrections
       and the carried vector differ.
     - high
     - Lane reports are merged in (node, slot) order before the root table,
       so the order does not depend on the lane count.
     - ``decoder.directed_d11`` (this case at LANES 4),
       ``decoder.x_lanes1`` and ``decoder.x_lanes4`` against the model
   * - R3
     - A FINAL round at kd+2d, or a FINAL frame behind a 60-round backlog,
       asks for a final window of more than 2d layers.
     - high
     - A window is final only when its FINAL round is at most kd+2d-1, and a
       FINAL record never counts as the launch round.
     - ``window.final_edge``, ``window.final_past_edge``,
       ``window.backlog``
   * - R4
     - After FINAL the round timer inserts erased rounds until link loss, and
       a FINAL that arrives just after its timeout is dropped as late.
     - medium
     - The round timer runs only from round 0 to FINAL, and a late FINAL is
       taken at the next expected round.
     - ``ingest.timeout`` (idle after FINAL past the link limit, FINAL
       after its round timed out), ``ingest.sequence``
   * - R5
     - A three-cycle core reset at a 25 MHz pclk is never seen by the bridge,
       and a longer one leaves the request high so the core performs a stale
       write after reset.
     - medium
     - Minimum reset width of four cycles of the slower clock. After reset
       the core ignores the request until it has seen it low, and the bridge
       starts an access only with the acknowledge low and the core ready.
     - ``regs.resets_slow_pclk``, ``regs.resets_fast_pclk``,
       ``regs.resets_near_pclk``, ``top.core_reset``, ``top.apb_reset``
   * - R6
     - In a Z-basis run the parity of the data bits on Z_L cannot be
       recovered from stabilizer parities, and the queue record had no field
       for it.
     - medium
     - Detection computes the raw logical parity of the FINAL data and the
       record carries it to the frame tracker.
     - ``top.clean_d3_z`` to ``top.clean_d11_x``
   * - R7
     - Four lanes at full rate need 32 node-store accesses a cycle against
       eight ports, and one 2P forest RAM makes a 10% window cost 800 to
       1,330 cycles in peeling alone.
     - medium
     - Growth is planned at about one node a cycle in the fuse phase, the
       forest is banked four ways, and a 10% window is budgeted at 1,500
       cycles by phase.
     - ``decoder_budget_1pct`` and ``decoder_budget_10pct`` (figures in the
       README)
   * - R8
     - Six back-to-back windows of 3,000 cycles from a depth of 2d peak at
       exactly 192 rounds, not about 150 as planned.
     - medium
     - A 10% window must take at most 2,700 cycles including reload, and is
       planned at 1,500.
     - ``top.burst`` (figures in the README)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A request for round 1,000 is made at round 1,330 after a burst. The
       history entry was overwritten by round 1,256, so the answer carries a
       later round's observable with good status.
     - high
     - A request whose round has left the 256-round history is answered with
       status EXPIRED. Requests are accepted and answered during stall.
     - ``frame.expire``, ``top.history``
   * - S2
     - A request pending across disable and enable is answered from the next
       experiment, and a request beyond the FINAL round blocks every later
       response.
     - high
     - Disable answers pending requests with LOST, a request at or beyond
       the FINAL round is answered INVALID once the final window commits, and
       a core reset discards pending requests.
     - ``frame.lost``, ``frame.basic``, ``frame.reset``, ``top.disable_ff``
   * - S3
     - A d = 11 run leaves a stuck ancilla's history full. After disable,
       d = 3 and enable, the healthy ancilla reads as hot, or a count
       underflows.
     - medium
     - Enable clears the hot counts, and history rows from before the
       experiment's round 0 count as zero.
     - ``detect.hot_d5``, ``detect.hot_d11``, ``top.hot_reconfig``
   * - S4
     - A lost top round fuses 60 nodes to B at load, and B's cluster passes
       the cap. One later defect joins it and the window raises a false
       patch lost.
     - medium
     - The cluster containing B is never capped, and a capped cluster that
       joins it loses its flag.
     - ``decoder.directed_d11``, ``top.lost_top``
   * - S5
     - A link that is dead from enable never starts the round timer, so no
       stall or patch lost is raised while T injections are granted.
     - medium
     - Stall with reason NO_LINK from enable until round 0 is queued, and a
       start timeout that raises patch lost.
     - ``monitor.stall``, ``ingest.timeout``, ``top.dead_link``
   * - S6
     - An APB reset one cycle after the bridge raised a write request clears
       the address and data that the core samples a few cycles later.
     - medium
     - The bridge holds address, direction, data and strobes in registers
       without reset, loaded only when a new access starts.
     - ``regs.resets_slow_pclk``, ``regs.resets_fast_pclk``

Calibrated edge weights
-----------------------

The calibrated edge weights of version 1.1 were reviewed the same way before
their design work, by a reviewer who had no part in the change and saw the
requirements, the architecture and the interface specification of version
1.0. The fixes are part of the interface specification and the
microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - One layer holds defects u, v and x, with weights 6 on u-v, 8 on v-x,
       6 on u-B, 7 on x-B and 12 or more elsewhere. Unit rounds fuse u-v in
       round 3, v-x in round 5 and x-B in round 7 and correct u-v and x-B. A
       step taken from each slot's own remainder fuses u-v and v-x in one
       pass and corrects u-B and v-x.
     - high
     - The step is the smallest limit over the edges, from r = w - c_x - c_y:
       ceil(r/2) when both ends grow and r when one does, with every node
       whose activity may change counted as growing.
     - ``decoder.calib_x_lanes4``, ``decoder.calib_z_lanes4`` and
       ``decoder.calib_x_lanes1`` (this case, long steps, ties and one-sided
       edges against the model's corrections and pass counts), and the
       ``decoder_weighted_*`` runs
   * - C2
     - At d = 11 an ancilla has boundary qubits 0 and 11, and qubit 0 is
       leaked. Table weights 14 and 5 need a BOUND weight of min(7, 5) = 5,
       and weights 4 and 14 need min(2, 14) = 2, so one flag code per slot
       cannot give both.
     - medium
     - The node entry keeps a second flag code and the expanded row a second
       weight for the other boundary qubit, and BOUND takes the lower weight
       after each qubit's flags.
     - ``decoder.two_boundary_x_d11``, ``decoder.two_boundary_z_d11``,
       ``top.cal_random_d3``, ``top.cal_random_d7``, ``top.cal_random_d11``
   * - C3
     - Generation g gives data qubit 17 weight 0, and software writes 6 and
       APPLY under traffic. Window k's layers are loaded, with their weight-0
       unions, once window k-1 has committed. A copy at launch gives the last
       layer and the growth weight 6, and the marker names g+1, whose model
       has none of those unions.
     - high
     - The copy is taken when a window commits, before the next window's
       first load, and that load waits for the expansion.
     - ``top.cal_apply_traffic`` (APPLY at random times, a qubit moving to
       and from weight 0)
   * - C4
     - While disabled at d = 11, software writes a d = 9 table and APPLY,
       then sets the distance to 9 and enables. The expansion still has the
       d = 11 geometry.
     - high
     - The table is expanded again after every copy, every CONFIG write and
       at enable, a CONFIG write restarts a running expansion, and the first
       load waits for it.
     - ``top.cal_distance`` (distance change after APPLY, CONFIG write
       during an expansion), ``calib.restart``
   * - C5
     - Under the first step rule (halved slot remainders, and a forced unit
       pass after every fusing pass), an isolated defect with every slot at
       15 takes steps of 1, 7, 4, 2 and 1. At 2.5 times the passes, the 10%
       window's growth of 450 cycles becomes about 2,740 cycles against the
       ceiling of 2,700.
     - medium
     - The exact per-edge step of C1, nodes that join in a pass counted in
       the next step instead of a forced unit pass, and growth budgets
       derived again from the model's pass counts with a calibrated table.
     - ``top.rate_cal``, ``top.burst_cal`` and
       ``decoder_budget_calibrated_1pct`` (figures in the README), and the
       decoder's pass count of every window against the model's
   * - C6
     - Shadow writes made after APPLY and before the copy go into that copy,
       so a window runs on a mix of two tables that its generation cannot
       name.
     - medium
     - While a copy is pending, a shadow write completes with PSLVERR, and
       TABLE_STATUS.PENDING shows the pending copy.
     - ``top.cal_pending``, ``regs.table_slow_pclk``,
       ``regs.table_fast_pclk``

Growth rate and correlated Y decoding
-------------------------------------

The plan for the growth rate and for correlated Y decoding was reviewed in the
same way. Both are built, and the rows name the tests of the instance.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - Two calibrated passes at the pass cost of version 1.1 give about 600
       cycles mean and 1,000 at the 99th percentile, so a growth rate that
       only meets the one-pass figures overruns the window period once
       correlation is on.
     - high
     - The growth-rate work is measured against the two-pass budget of about
       320 cycles a pass at the 99th percentile. Several groups are in
       flight in the growth scan, and a pass queries again only the
       candidates that a union may have changed.
     - ``top.rate_corr`` (correlation on, reset table: 296.9 cycles mean
       decode, 430 cycles feed-forward at the 99th percentile) and
       ``top.rate_cal_corr`` (calibrated table: 475.0 cycles mean, 751 cycles
       feed-forward at the 99th percentile), both over 2,000 windows under
       ``make figures``, and ``top.rate_cal_corr_load`` at the
       specification's load over 40 draws (809 cycles, a known failure).
       They report the cycles of each pass and of the marks per type (pass 1
       350 and pass 2 373 cycles at the 99th percentile on X with the
       calibrated table), as
       ``decoder_budget_calibrated_1pct`` does for the decoder alone.
   * - Y2
     - A serial mark phase and a barrier across both types put a 10% window
       at 2,950 to 3,050 cycles, a burst peak of 188 to 196 rounds.
     - high
     - Marks are written as the other type's pass-1 peel emits them, and each
       type starts pass 2 when its own pass 1 has ended and its marks have
       landed.
     - ``top.burst_corr`` (peak 70 rounds, back within 90.0) and
       ``top.burst_cal_corr`` (peak 151 rounds, back within 287.5, burst
       windows at most 4,099 cycles), which report the mark cycles per type
       (at most 659), ``top.burst_cal_corr_load`` at the specification's load
       (38 of 40 draws within both limits, a known failure), ``window.corr_route`` and ``window.corr_random`` for
       the end of each type's marks
   * - Y3
     - d = 11, Y faults on data qubits 24 and 25 in one layer. Both marks touch
       Z ancilla 7, and a second read-modify-write issued before the first
       write loses one mark.
     - medium
     - Forward in-flight writes into a mark update, or merge a node's marks
       before the write.
     - ``top.corr_same_node`` against the model, ``mark.x`` and ``mark.z``
       (two to four marks on one node back to back, with every node word
       read after the marks have landed)
   * - Y4
     - A query for node (2,5) issued after the unions up to its row returns
       active, and a later union of the same pass, reported by (3,5), makes
       its cluster even.
     - low
     - The queries of a pass follow its last union. A candidate keeps its
       activity only when no union of the pass can have changed it.
     - ``decoder.late_union_x_lanes1``, ``decoder.late_union_x_lanes4``,
       ``decoder.late_union_z_lanes1``, ``decoder.late_union_z_lanes4`` (16
       cases of this kind against the model), ``decoder_hazards_*``, and the
       growth engine's assertion that an activity result follows every union
       of its pass
   * - Y5
     - X ancilla (1,1) has boundary qubits 0 and 11 at weights 14 and 4. A
       correction on its boundary slot marks qubit 0, while the error lies on
       qubit 11.
     - low
     - The mark goes to the qubit whose weight after its flags set the slot's
       weight, the canonical one on a tie. The committed correction stays on
       the canonical qubit.
     - ``top.corr_boundary`` against the model, both weight orders, and
       the ``decoder.mark_qubits_*`` tests, which compare every pass-1
       correction with the qubit that the model marks

Root table throughput
---------------------

The plan to walk several root table requests at once was reviewed in the same
way before its design.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Request A walks end x to root R, and R then loses a union whose write
       lands. Request B takes x and shares A's walk. Once A resolves, R leaves
       the table of touched roots, and B resolves with R as a root.
     - high
     - Each end carries the stamp of its walk's first read, a row of the
       table leaves only when no end in the find stage has an earlier or
       equal stamp, and an end shares only a walk whose own request is still
       in the find stage.
     - ``root_stream_same_node_lanes1``, ``root_stream_same_node_lanes2``
       and ``root_stream_same_node_lanes4`` (same-node ends in consecutive
       requests while a union of their root lands), ``root_lanes*``,
       ``root_harness_random`` and ``root_harness_flight`` against their
       lane-order references, and the assertions ``a_touched_no_overflow``
       and ``a_share_in_find``. A copy that takes its own stamp gives 8
       mismatches in ``root_lanes4``, and a chain of copies overflows the
       table in ``root_harness_random``.
   * - T2
     - Requests i and i+1 both join into cluster W while W's bank is busy.
       Both writes wait, and they leave in one cycle or the older lands last.
     - high
     - The newer write replaces a waiting write of its word, and no bank
       writes one word on both ports in a cycle.
     - ``root_stream_bank_lanes1`` and ``root_stream_bank_lanes4`` (one
       large cluster winning back to back, every end in one bank), and the
       assertions ``a_one_write_per_word`` and ``a_no_word_both_ports`` in
       every simulation. Without the replacement ``root_lanes4`` fails
       ``a_one_write_per_word``.
   * - T3
     - A lookup of about 40 entries before the resolve's two-lane size compare
       breaks the 12.5 ns path.
     - high
     - A correct stage looks the found roots up and registers them. The
       resolve corrects only for the previous request, and the table applies
       each union record from its register.
     - The root table laid out alone meets the clock at both corners
       (``make pnr PNR_UNITS=amb_root PNR_BLOCKS=``), with the request, the
       write ports and the tag compare registered. The figures are in the
       guide in ``syn/``.
   * - T4
     - One request every two cycles is the resolve's ceiling, and six
       distinct ends need about 18 bank accesses against 16.
     - medium
     - The figure is the decoder's need, and the find slots are sized from
       the measured walk latency.
     - ``root_stream_10pct_rate`` (0.51 requests a cycle on the recorded 10%
       stream, against one every three cycles), ``decoder_budget_1pct`` and
       ``decoder_budget_10pct`` (0.44 nodes a cycle at 10%, short of the 0.6
       asked for, see Known issues in the README)
   * - T5
     - The whole-table proof at depth 8 reaches one union group, and the new
       hazard needs three requests and a landing.
     - medium
     - A harness with two find slots proves the table's invariant by
       induction. A proof that stays bounded states its depth and reach.
     - ``flight.sby`` (``make formal``) holds the harness, and its induction
       does not close (only the base case of the order task passes), so it is
       listed as an open proof. Its properties run as concurrent assertions in
       ``root_harness_flight``, where about 3,800 requests leave the find
       stage with a root that missed a union. ``handoff.sby`` passes by
       induction with two find slots, and ``root.sby`` passes bounded at depth
       7 with four.
