Ambert-QEC microarchitecture
============================

The instance is a chain of units in the core clock domain, with the APB front
end alone on ``i_pclk``. Types, widths and record layouts are defined once in
``amb_pkg``, and every unit uses them. This document gives the units, the
signals between them and the rules each side relies on. What is seen at the
instance's ports is in the Ambert-QEC interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Copies
     - Job
   * - amb_ingest
     - 1
     - AXI4-Stream slave, round sequencing, erased fill, round and start
       timers, error pulses. Its amb_ingest_frame registers the stream, parses
       the fields and checks length, CRC and header.
   * - amb_detect
     - X, Z
     - detection events, first and final layers, raw logical parity, hot
       history and counters, time flag codes
   * - amb_synq
     - 1
     - 256-round queue, record assembly, exact depth, overflow, release
   * - amb_window
     - 1
     - launch and final rules, layer loading, commit filter, carried defects,
       trace and table generation, budget timer
   * - amb_calib
     - 1
     - active calibration table, generation, expansion by ancilla and slot
   * - amb_decoder
     - X, Z
     - groups amb_graph, amb_grow, amb_root, amb_peel and amb_mark
   * - amb_frame
     - 1
     - observables of the committed windows, history, feed-forward FIFO and
       responses, final outcome
   * - amb_monitor
     - 1
     - throttle, grant pacing, stall and reason, sticky patch lost
   * - amb_regs
     - 1
     - register file, shadow calibration table, counters, interrupts,
       instance state (clk). Its
       amb_regs_thresholds holds the timing, limit and threshold registers
       (0x020 to 0x064).
   * - amb_apb_bridge
     - 1
     - APB4 slave and request/acknowledge crossing (pclk)
   * - amb_qec
     - 1
     - top, wiring only

Shared modules: amb_pkg, amb_geom_shape, amb_geom_locate, amb_geom_anc,
amb_crc32, amb_ram_1p, amb_ram_2p, amb_sync, amb_fifo.

Instance state
--------------

amb_regs owns the instance state and drives it to every unit.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``run``
     - CTRL.ENABLE set, initialization done, patch not lost. Units clear
       their experiment state while it is low.
   * - ``start``
     - one-cycle pulse in the first cycle of ``run`` after enable. Units
       reset their round counters, carried defects and hot counts.
   * - ``initializing``
     - clear pass running, the AND of every unit's ``o_init_done`` low
   * - ``patch_lost``
     - from amb_monitor, sticky

A unit that sees ``run`` low abandons its work within one cycle and returns
to idle, keeping no pending output.

Shared modules
--------------

Code geometry
~~~~~~~~~~~~~

The geometry is computed, not stored. Each unit that needs it holds one
``amb_geom_shape`` per stabilizer type, which registers the shape of the
configured distance: the distance d, the row width w, the last row and the
ancilla count. It also gives the data-qubit count and the row-0 and column-0
masks of the logical operators. The shape changes only while the instance is
disabled, and any value other than the five legal distances gives an empty
code.

In raster order every X row (plaquette rows 0 to d) holds w = (d-1)/2
ancillas and every Z row (plaquette rows 1 to d-1) holds w = (d+1)/2, so an
ancilla is placed by its row r, counted from the type's first plaquette row,
and its column c within that row. ``amb_geom_locate`` finds r and c from the
ancilla index a as a product with the rounded-up reciprocal of w, which is
exact for every 6-bit index at the widths that occur. A unit that visits
ancillas in raster order steps the position with ``geom_step`` from
``amb_pkg`` instead. ``amb_geom_anc``, one per lane, derives the rest from a,
r and c. In the table, p is 1 on an odd plaquette row (r odd for X, r even
for Z), "first" means c = 0 and "last" means c = w-1.

.. list-table::
   :header-rows: 1

   * - Output
     - X type
     - Z type
   * - Space neighbours NW, NE, SW, SE
     - a-w-p, a-w+1-p, a+w-p, a+w+1-p
     - same
   * - Neighbour exists
     - NW and NE not in the first row, SW and SE not in the last row, NW and
       SW not first with p = 1, NE and SE not last with p = 0
     - same
   * - North-west corner qubit
     - 2(a-w+floor(r/2))
     - 2(a-floor(r/2))-1
   * - NE, SW, SE corner qubits
     - NW+1, NW+d, NW+d+1
     - same
   * - Corner valid
     - NW and NE not in the first row, SW and SE not in the last row
     - NW and SW not first with p = 1, NE and SE not last with p = 0
   * - Boundary qubits
     - valid NW and SW when first with p = 1, valid NE and SE when last with
       p = 0
     - valid NW and NE in the first row, valid SW and SE in the last row

The corner sums wrap modulo 128 for a corner off the grid, whose valid bit is
then low. The canonical boundary qubit is the lowest boundary qubit. The
reference model's geometry is an independent implementation of the Code
geometry section of the interface specification, and the geometry unit test
compares the shape, the lane modules and the step with it at every distance
and type.

amb_crc32
~~~~~~~~~

One 32-bit word per cycle, reflected CRC-32 with polynomial 0xEDB88320,
initial value 0xFFFFFFFF and final inversion, bytes taken least significant
first, equal to zlib's ``crc32``. The output is the finished CRC of the words
so far, 0 after a clear. A clear and a word in the same cycle start a new CRC
from that word.

amb_ram_1p and amb_ram_2p
~~~~~~~~~~~~~~~~~~~~~~~~~~

Synchronous RAMs with one or two read/write ports, bit-mask writes, and read
data one cycle after the address. Parameters WORDS and WIDTH. Arrays of more
than 4,096 bits map to the kit's sg13g2_sram macros in synthesis (DLY tied
to 1, BIST ports tied off inside the wrapper), smaller ones to flops.
amb_ram_2p also takes MACRO, which builds an array of any size from macros.
The simulation model returns X after a write and read of one address on the
two ports of amb_ram_2p in the same cycle, and powers up with random contents.
Read data holds until the next read of that port. Two writes to one word in
the same cycle are illegal, because the macros have no conflict handling. An
address at or past WORDS is illegal too. The flop build of amb_ram_2p then
writes nothing and reads zero, and the simulation model flags the access.
Callers register read data before any logic wider than a mux.

amb_sync and amb_fifo
~~~~~~~~~~~~~~~~~~~~~

amb_sync is a two-flop synchronizer with a reset value parameter. amb_fifo is
a synchronous valid/ready FIFO with parameters WIDTH and DEPTH, flop storage,
and a count output.

Ingest to detection
-------------------

amb_ingest presents one ``round_rec_t`` at a time with ``o_rec_valid``. It is
taken when both detection units are ready in the same cycle (the top ANDs the
two readies). Each detection unit is then busy for a fixed number of cycles
and raises ``o_valid`` for one cycle with its ``detect_out_t``. Both units
have the same latency, so their outputs are valid in the same cycle.

amb_ingest_frame registers every stream word before the parser and the CRC,
so no port input reaches the CRC's XOR tree. A frame is judged in the cycle
after its last word, and amb_ingest then holds it as the pending frame until
it is sequenced. Because ``o_s_tready`` is a register, one more word can be
taken after the last word of a good frame. That word can only be the next
header, so the parser keeps the type and basis of the pending frame apart from
the header registers. A frame judged while a round timeout is already due
waits for that timeout, which keeps the order that the port saw.

.. list-table:: amb_ingest
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_s_tvalid``, ``o_s_tready``, ``i_s_tdata``, ``i_s_tlast``
     - 
     - 
     - syndrome stream
   * - ``i_run``, ``i_start``, ``i_enable``, ``i_patch_lost``
     - in
     - 1
     - instance state; ``i_enable`` is CTRL.ENABLE
   * - ``i_distance``
     - in
     - DIST_W
     - CONFIG.DISTANCE
   * - ``i_round_timeout``, ``i_start_timeout``, ``i_link_limit``
     - in
     - 16, 32, 8
     - registers
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - 
     - round_rec_t
     - record to detection
   * - ``o_first_round``
     - out
     - 1
     - pulse when round 0 is handed to detection
   * - ``o_lost_link``, ``o_lost_start``
     - out
     - 1
     - patch-lost event pulses
   * - ``o_count_ok``, ``o_count_crc``, ``o_count_length``,
       ``o_count_header``, ``o_count_duplicate``, ``o_count_late``,
       ``o_count_timeout``
     - out
     - 1
     - counter pulses
   * - ``o_count_gap``
     - out
     - 1
     - pulse per gap round inserted

.. list-table:: amb_detect (parameter TYPE)
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_run``, ``i_start``
     - in
     - 1
     - instance state
   * - ``i_distance``, ``i_init_basis``, ``i_hot_threshold``
     - in
     - 
     - registers
   * - ``i_valid``, ``o_ready``, ``i_rec``
     - 
     - round_rec_t
     - record in
   * - ``o_valid``, ``o_out``
     - out
     - detect_out_t
     - result, one cycle, no backpressure
   * - ``o_hot_rise``
     - out
     - 1
     - pulse when an ancilla becomes hot
   * - ``o_init_done``
     - out
     - 1
     - initialization pass over

``detect_out_t`` carries the record's status, basis, the type's events,
time flag codes and hot flags, the raw logical parity (nonzero only in the type
that the FINAL basis measures) and the data qubits' leakage and erasure
flags.

Queue
-----

.. list-table:: amb_synq
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_run``
     - in
     - 1
     - queue is emptied while low
   * - ``i_wr_valid``, ``i_wr_x``, ``i_wr_z``
     - in
     - detect_out_t
     - write of one round
   * - ``i_rd_valid``, ``i_rd_offset``
     - in
     - 8
     - read of the record at offset from the oldest held
   * - ``o_rd_valid``, ``o_rd_rec``
     - out
     - queue_rec_t
     - read data, two cycles after the request
   * - ``i_release``, ``i_release_count``
     - in
     - LAYER_W
     - release the oldest rounds
   * - ``o_depth``
     - out
     - DEPTH_W
     - rounds held
   * - ``o_newest_final``
     - out
     - 1
     - the newest record held is FINAL
   * - ``o_overflow``
     - out
     - 1
     - patch-lost event pulse

Calibration table
-----------------

amb_regs holds the shadow table that APB reaches, sets PENDING on APPLY and
refuses a shadow write while PENDING is set. amb_calib holds the active
table, its generation and the table expanded by ancilla and slot for each
type, which the decoders read. Both tables are ``cal_table_t``, 1,456 bits
each, and the expanded rows are ``cal_rows_t``, 1,920 bits per type. All of
them are flops, because a growth lane reads the whole row of its node in one
cycle. The top eight bits of the table hold W_c of each graph (TABLE_CORR).
W_c is not expanded, and amb_calib drives the active table's W_c straight to
the decoders on ``o_corr_weight``. It changes only with a copy, which is taken
at a commit or while disabled, so it is stable while a window decodes. A copy
restarts the expansion also when only W_c has changed.

.. list-table:: amb_calib
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_enable``
     - in
     - 1
     - CTRL.ENABLE
   * - ``i_distance``
     - in
     - DIST_W
     - CONFIG.DISTANCE
   * - ``i_config_write``
     - in
     - 1
     - pulse in the cycle CONFIG is written
   * - ``i_shadow``
     - in
     - cal_table_t
     - shadow table from amb_regs
   * - ``i_pending``
     - in
     - 1
     - TABLE_STATUS.PENDING
   * - ``i_commit``
     - in
     - 1
     - window commit pulse (``o_window_commit`` of amb_window)
   * - ``o_copy``
     - out
     - 1
     - high in the cycle a copy is taken
   * - ``o_generation``
     - out
     - GEN_W
     - generation of the active table
   * - ``o_corr_weight``
     - out
     - STAB_TYPES x WEIGHT_W
     - W_c of the active table, indexed by stabilizer type, for the
       decoders' ``i_corr_weight``
   * - ``o_rows_x``, ``o_rows_z``
     - out
     - cal_rows_t
     - expanded weights of each type, stable while ``o_ready`` is high
   * - ``o_ready``
     - out
     - 1
     - no expansion running or starting

Copy
~~~~

A copy is taken in a cycle in which ``i_pending`` is high and either a window
commits or the instance is disabled. ``o_copy`` is high in that cycle, the
active table takes ``i_shadow`` and the generation increments on the edge
that ends it, and amb_regs clears PENDING on the same edge. The instance
counts as disabled while ``i_enable`` is low and also in the first cycle
after it rises. A CTRL write that sets ENABLE and APPLY together raises both
on one edge, and without that cycle the copy would wait for the first commit
and window 0 would run on the old table. An APPLY performed in the cycle of a
commit sets PENDING on the edge that ends that cycle, so it waits for the
next commit.

A core reset returns the active table to 2 and the generation to 0. The rows
are expanded at the enable rise, before any window loads.

Expansion
~~~~~~~~~

The expansion fills one ``cal_row_t`` per ancilla a and type from the active
table and the geometry of ``i_distance``. For the X type the table weights
are ``data_x`` and the time entry is a, and for the Z type they are ``data_z``
and n + a, with n = (d*d - 1)/2.

.. list-table::
   :header-rows: 1

   * - Row field
     - Weight
   * - ``slot[NW]`` to ``slot[SE]``
     - the table weight of the slot's data qubit (its corner qubit) when the
       slot exists, 0 otherwise
   * - ``slot[BOUND]``
     - the table weight of the canonical boundary qubit, 0 when the ancilla
       has no boundary qubit
   * - ``second``
     - the table weight of the other boundary qubit, or ``slot[BOUND]`` when
       the ancilla has one boundary qubit
   * - ``slot[DOWN]``, ``slot[UP]``
     - the ancilla's time entry

Rows of ancillas at or past n are 0. The time slots are filled for every
ancilla below n, and every user masks a row with slot existence in its
layer.

An expansion starts after every ``o_copy``, every ``i_config_write`` and every
rise of ``i_enable``, and reads the table and the distance from the next
cycle, when both hold their new values. A start during an expansion restarts
it. An expansion ends within 64 cycles. ``o_ready`` is low in the cycle of
``o_copy``, of ``i_config_write`` and of an enable rise, and stays low until
the expansion that it started has finished.

amb_window holds the first load of every window until ``i_table_ready`` is
high in the cycle of that load, and latches ``i_table_generation`` with it.
``o_ready`` can fall in the cycle of the commit that takes a copy, so the
load must test it in the same cycle. Nothing restarts the expansion while a
window is loaded or decoded, because a copy is taken only at a commit or while
disabled, CONFIG is written only while disabled, and the enable rise comes
before window 0. The rows and the generation therefore hold from a window's
first load to its commit.

Window manager and decoders
---------------------------

amb_window tracks the round at the head of the queue (the first round of the
next window). It reads records in order, turns each into one
``layer_load_t`` per type and hands them to both decoders as soon as the
previous window has committed. The window launches when the queue holds its
last record, which is a depth of at least 2d or a FINAL record at the end of
the queue, and ``o_window_launch`` pulses in the next cycle. Once every layer
is loaded, amb_window pulses ``launch`` with each type's ``window_shape_t``,
which starts the decoders. The decoders run, stream every corrected tree edge
as a ``correction_t`` (kind SPACE or TIME and layer, order free), and pulse
``done`` with a status. The window manager filters the commit region,
updates the carried defects, drives the trace ports and the frame tracker,
and releases the queue. It decides the commit in the cycle of the later
``done`` pulse, so ``o_window_commit`` follows it by one cycle. A decoder's
last correction is accepted at least one cycle before its ``done``, so the
ring, the carried defects and the frame tracker already hold it then.

The budget timer and the backlog monitor time a window from
``o_window_launch`` to ``o_window_commit``, so WINDOW_BUDGET, DECODE_TIME, the
elapsed input of the throttle and STALL_TIME include the load. The launch rule
is checked in the load state, whose first cycle comes two cycles after the
commit, when the queue has already released the committed rounds. In a
backlog, ``o_window_launch`` therefore pulses two cycles after
``o_window_commit`` of the previous window, and all 2d layers load inside the
window's time. Without a backlog, the earlier layers load as their frames
arrive, and only the last layer loads between the launch and ``launch``. A
window whose budget runs out during its load raises patch lost and never
starts the decoders.

Each type's committed corrections wait in a ring (amb_window_ring) until they
leave on the trace port, one a cycle, followed by the marker. The frame
tracker does not wait for them. It takes the corrections of the committed pass
as the ring accepts them, and the window at ``o_window_commit`` (`Frame
tracker`_). When the run
ends, the ring drops only the entries of the window that has not committed,
and the send sequence finishes the committed window. The next commit waits
until that marker has left, so the trace of a later experiment cannot
overtake it.

Each marker carries the generation that amb_window latched at the first load
of its window. A copy taken at a commit changes ``i_table_generation`` while
that window's corrections are still leaving, and the next window latches the
new value at its first load. The latched generation therefore travels with
the commit to the send sequence and is held there until the marker has left.

Two passes
~~~~~~~~~~

With correlation on, amb_window runs each window as load, pass 1, marks,
pass 2 and commit. It copies ``i_correlate`` (CONFIG.CORRELATE) when it
pulses ``launch``, and drives the copy to both decoders as ``o_correlate``,
so the window manager and the decoders always agree on a window's mode. The
register can change only while the instance is disabled, so a copy per
window gives the same result as a copy per run.

Each type has an amb_window_marks that takes that type's pass-1 corrections
(``o_corr_first`` set) and turns them into marks for the other decoder.

* A pass-1 correction is accepted in the cycle it is offered, because the
  other decoder never holds a mark back. It never reaches the ring, so it is
  neither committed nor counted in the carried defects.
* A SPACE correction leaves one cycle later as a ``mark_t`` of its layer and
  index. A TIME correction marks nothing. The decoder that receives the mark
  drops it when its layer holds no node of that type.
* ``i_marks_end`` of the other decoder is pulsed two cycles after
  ``o_first_done``, which puts it at least one cycle after the last mark.
  When the type has no graph (no layer, or one layer with ``bottom_open``
  set), the pulse comes two cycles after ``launch`` instead, and a later
  ``o_first_done`` of that type is ignored. The pulse is sent once per
  window.

Each decoder starts its own pass 2, so the window manager only collects
pass-2 corrections and waits for both ``o_done`` pulses, as with correlation
off. A pass-1 status of CAPPED raises patch lost as a final status does, and
the window does not commit. The budget timer therefore covers both passes and
the marks.

At the commit, amb_window latches each decoder's ``o_mark_status`` for the
marker, because the next window may launch before the marker leaves. The
marker's ``marks`` field is this status with correlation on and zero with it
off. For each type whose list overflowed, ``o_mark_overflow_x`` or
``o_mark_overflow_z`` pulses with ``o_window_commit``, so a window that is
lost is not counted. With correlation off, no mark or end of marks is sent,
every correction goes to the ring and the trace equals version 1.1's.

A disable, patch lost or core reset flushes the marks and a pending end of
marks together with the rest of the window, in either pass. The decoders
abandon both passes on the same ``i_run``.

DECODE_TIME and the window-time threshold of the backlog monitor likewise
include both passes, the marks and the wait for the slower type.

``layer_load_t`` carries the layer number, the events after the carry XOR,
every ancilla's time flag code (the edge to the next layer) and every data
qubit's space flag code. A flag code is erased 0, leaked 1 or normal 2, and
the time code already holds the erased round and the hot flag. The weights
themselves are formed in the decoders from the codes and the expanded table
(`Graph store`_). ``window_shape_t`` gives the number of layers, whether
layer 0 is absent with a DOWN edge of layer 1 to B (``bottom_open``), and
whether the top layer's UP edge goes to B (``top_open``).

.. list-table:: amb_decoder (parameters TYPE, LANES)
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_distance``, ``i_cluster_cap``
     - in
     - 
     - registers
   * - ``i_weights``
     - in
     - cal_rows_t
     - expanded weights of the type, to amb_graph and amb_grow
   * - ``i_run``
     - in
     - 1
     - abandon the window while low
   * - ``i_open``
     - in
     - 1
     - pulse, new window: advances the window tag
   * - ``i_load_valid``, ``o_load_ready``, ``i_load``
     - 
     - layer_load_t
     - one layer per transfer
   * - ``i_launch``, ``i_shape``
     - in
     - window_shape_t
     - pulse, start decoding the loaded layers
   * - ``o_corr_valid``, ``i_corr_ready``, ``o_corr``
     - 
     - correction_t
     - corrections
   * - ``o_done``, ``o_status``
     - out
     - decode_status_e
     - pulse after the last correction
   * - ``o_busy``
     - out
     - 1
     - between launch and done
   * - ``o_passes``
     - out
     - 16
     - growth passes of the window in progress, held from ``o_done`` until
       the next launch
   * - ``o_init_done``
     - out
     - 1
     - tagged RAMs cleared after reset

Inside the decoder, amb_grow reads and writes the node store of amb_graph,
asks amb_root for the activity of each frontier node's cluster, and sends
fused-edge reports to amb_root in canonical order, up to LANES a cycle. It
scans the frontier with amb_grow_iter, finds the far end of every slot of a
scanned group with amb_grow_slots, and shares the node store's eight ports
among the lanes with amb_grow_ports.
amb_root applies them in lane order, and sends each tree edge (node and slot)
to amb_peel.

A flush (``i_open`` high or ``i_run`` low) returns the control state of every
unit at once. The wide flop maps are cleared one cycle later from one register
of the decoder: the zero, candidate, fresh, frontier and anchor bitmaps of
amb_grow_bitmaps, the peeled map of amb_peel and the leaf map of amb_peel_build.
``i_open``, ``i_run`` and ``i_rst_n`` then drive that register instead of
thousands of map bits. Every unit is idle in the cycle after a flush or a reset,
and no map is written or read in it, which each unit asserts. The maps have no
reset of their own, because the clear register is held high during a reset.

amb_root is described under Root table below.

amb_peel keeps the forest in four banks, split like the other per-node RAMs.
While growth runs, amb_peel_build takes the tree edges from amb_root one a
cycle. It reads both ends of an edge, and two cycles later writes each end back
with its tree degree raised by one and the edge's slot toggled in its XOR of
tree slots. A write to the same node in either of the two cycles before is
forwarded into that update. The build also keeps a flop map of the nodes of
degree one. Once growth has ended, one amb_peel_scan per bank reads every node
in that map and queues the true leaves by the bank of the node
(amb_peel_lane). Each lane fills two request slots while the scan runs. A leaf
that a peel finds is held in a four-entry FIFO of its lane and is offered ahead
of the queued leaves, which keeps the peel of a long chain from waiting behind
the scanned leaves. Once the scan has ended, the engine peels up to four leaves
a cycle, at most one per lane, with one far-end read per bank and the same
forwarding. The read of a bank goes to the first request that asks for it, the
first slots of the four lanes ahead of the second slots. Corrections leave
through one FIFO per lane and a round-robin merge (amb_peel_corr). The forest
entry and the helper functions are in amb_peel_pkg.

The forest banks are SRAM macros, so every forest read is captured through the
bank and port mux alone. The window tag of the captured word is compared in the
next stage, where a stale word reads as the default entry.

.. list-table:: amb_window
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_run``, ``i_start``
     - in
     - 1
     - instance state
   * - ``i_distance``, ``i_init_basis``, ``i_window_budget``
     - in
     - 
     - registers
   * - ``i_table_ready``, ``i_table_generation``
     - in
     - 1, GEN_W
     - from amb_calib, the first load of a window waits for ready
   * - ``i_correlate``
     - in
     - 1
     - CONFIG.CORRELATE, copied at each ``launch``
   * - queue read and release, ``i_depth``, ``i_newest_final``
     - 
     - 
     - to amb_synq
   * - ``o_open``, ``o_load_valid_x``, ``o_load_valid_z``,
       ``i_load_ready_x``, ``i_load_ready_z``, ``o_load_x``, ``o_load_z``,
       ``o_launch``,
       ``o_shape_x``, ``o_shape_z``, ``o_correlate``
     - out
     - 
     - to both decoders
   * - ``i_corr_*_x``, ``i_corr_*_z``, ``i_done_x``, ``i_done_z``,
       ``i_status_x``, ``i_status_z``
     - in
     - 
     - from both decoders
   * - ``i_corr_first_x``, ``i_corr_first_z``, ``i_first_done_x``,
       ``i_first_done_z``, ``i_mark_status_x``, ``i_mark_status_z``
     - in
     - 
     - pass-1 flags and mark status from both decoders
   * - ``o_mark_valid_x``, ``o_mark_x``, ``o_marks_end_x`` and the same for
       Z
     - out
     - mark_t
     - marks for the decoder of that type, from the other type's pass 1
   * - ``o_mark_overflow_x``, ``o_mark_overflow_z``
     - out
     - 1
     - pulses to MARK_OVERFLOWS with the commit
   * - ``o_trace_x_valid``, ``o_trace_x``, ``o_trace_z_valid``, ``o_trace_z``
     - out
     - trace_t
     - committed corrections and markers with the generation
   * - ``o_final_valid``, ``o_final_round``, ``o_final_basis``,
       ``o_final_raw``
     - out
     - 
     - pulse with the final window's ``o_window_commit``, to amb_frame
   * - ``o_window_launch``, ``o_window_commit``
     - out
     - 1
     - pulses to amb_monitor and the counters
   * - ``o_commit_round``, ``o_commit_any``
     - out
     - 32, 1
     - last committed round and whether any round is committed
   * - ``o_done``
     - out
     - 1
     - level, final window committed
   * - ``o_lost_budget``, ``o_lost_capped``
     - out
     - 1
     - patch-lost event pulses

Correlated decoding
~~~~~~~~~~~~~~~~~~~

This section gives the signals and field layouts of correlated Y decoding
(CONFIG.CORRELATE, see the interface specification's Decode order), which
version 1.2 adds.

With correlation on, each decoder decodes a window twice from one load. Pass 1
runs as with correlation off, but its corrections leave with ``o_corr_first``
set and go to the other type's decoder as marks, never to the commit filter.
The decoder then starts pass 2 by itself once its own pass 1 has ended,
``i_marks_end`` has been seen and every accepted mark has landed in the node
store. Only pass 2's corrections reach the commit filter. With correlation
off, ``o_corr_first`` is never set, no mark is accepted and every port behaves
as in version 1.1.

.. list-table:: amb_decoder ports added for correlated decoding
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_correlate``
     - in
     - 1
     - decode the next launched window in two passes, sampled at
       ``i_launch``
   * - ``i_corr_weight``
     - in
     - WEIGHT_W
     - W_c of the type, from the active table, stable while a window decodes
   * - ``o_corr_first``
     - out
     - 1
     - with ``o_corr``: a pass-1 correction. Its ``index`` is then the
       qubit that the correction marks (for a boundary slot with two qubits
       the one whose weight after its flags set the slot's weight, the
       canonical one on a tie), and a TIME correction marks nothing
   * - ``i_mark_valid``, ``i_mark``
     - in
     - mark_t
     - a mark for this type, from the other type's pass-1 corrections, one a
       cycle, never held back
   * - ``i_marks_end``
     - in
     - 1
     - pulse: every mark of the window has been sent
   * - ``o_first_done``
     - out
     - 1
     - pulse after the last pass-1 correction, with ``o_status`` of pass 1
   * - ``o_done``, ``o_status``
     - out
     - 
     - pulse after the last correction of the committed pass (pass 2 with
       correlation on)
   * - ``o_mark_status``
     - out
     - mark_status_t
     - held from ``o_done`` until the next launch: the pass applied marks,
       the list overflowed
   * - ``o_mark_cycles``
     - out
     - 16
     - cycles from the end of pass 1 to the start of pass 2, held like
       ``o_passes``

``amb_pkg`` gains these types:

.. list-table::
   :header-rows: 1

   * - Type
     - Fields
   * - ``mark_t``
     - ``layer`` (LAYER_W), ``qubit`` (DATA_W)
   * - ``mark_status_t``
     - ``overflow``, ``applied`` (1 each, ``applied`` at the bottom)
   * - ``trace_t``
     - gains ``marks`` (mark_status_t) above ``generation``, zero except on a
       marker with correlation on
   * - ``cal_table_t``
     - gains ``correlated[2]`` (WEIGHT_W each, index the stabilizer type) at
       its top, reset value 1
   * - ``node_entry_t``
     - gains ``pass`` (1), ``mark[5]`` (slots NW, NE, SW, SE and BOUND) and
       ``mark2`` (the second boundary qubit), 62 bits in all

The node entry is, from the top: ``epoch`` (61:59), ``pass`` (58), ``mark2``
(57), ``mark[5]`` (56:52), ``defect`` (51), ``code[7]`` (50:37), ``code2``
(36:35), ``count[7]`` (34:7) and ``fused[7]`` (6:0). The low 55 bits keep their
places. ``count`` and ``fused`` read as zero unless ``pass`` equals the pass
in progress (0 in pass 1, 1 in pass 2), so pass 2 starts without a clear
pass, and every write of a growth field sets ``pass`` to the pass in progress.
A mark write keeps every other field. The mark bits of a stale entry read as
zero. A marked slot end weighs min(w, W_c), with w its weight after the table
and its flag, in pass 2 only and only when the type's list did not overflow.
For BOUND the slot weighs the lower of its two qubits' weights after their
marks.

Each decoder keeps a mark list of MARK_LIST_SIZE (256) entries. A mark whose
layer holds no node of the type (layer 0 when ``bottom_open`` is set, or a
layer at or above ``layers``) is dropped and not counted. A mark accepted
beyond the 256th sets the overflow flag, after which the list takes no more
and pass 2 ignores every mark bit. Marks wait in the list until the decoder's
own pass-1 growth has ended and are then written by read-modify-write through
the node store's ports. The qubit-to-node map is a constant table by
distance (``amb_mark_geom``, generated), which gives for a qubit of type t
its one or two ancillas, the slot of each, and for a boundary qubit whether
it is the canonical or the second one.

The window manager sends each pass-1 SPACE correction of type s as a mark to
the decoder of the other type and pulses that decoder's ``i_marks_end`` when
it has sent the mark of the last correction before ``o_first_done`` of type
s, or at launch when type s has no graph. A pass-1 status of capped raises
patch lost as a final status does.

Two passes
^^^^^^^^^^

The decoder samples ``i_correlate`` with ``i_launch``. With it low, the
window runs once and the decoder behaves as in version 1.1. With it high, the
decoder runs the same load twice, and its control adds one state between the
passes.

.. list-table:: Decoder states of a correlated window
   :header-rows: 1

   * - State
     - Pass 1
     - Pass 2
   * - ``STATE_GROW``
     - growth from the load
     - growth from the replayed defects, with the marks
   * - ``STATE_DRAIN``
     - marks may land from here on, because growth has stopped using the
       node store
     - as pass 1
   * - ``STATE_PEEL``
     - corrections leave with ``o_corr_first``, then ``o_first_done``
     - corrections leave as committed ones, then ``o_done``
   * - ``STATE_MARKS``
     - 
     - after ``o_first_done``: the defect replay, then the wait for the marks

In the cycle of ``o_first_done`` the root table and the peeling engine take a
flush. Both are idle then, but the root table still holds the touched roots of
the last unions of pass 1, and a find in pass 2 would take them for current.
The pass bit of the decoder (``pass_r``) is set in the next cycle. The root
table and the forest carry it below the window's epoch in their tag, which is
``TAG_W`` = ``EPOCH_W`` + 1 bits wide (parameter ``TAG_W`` of amb_root, and
the ``epoch`` field of ``forest_t``), so every word of pass 1 reads as the
default entry in pass 2. The graph store takes the same bit as the pass in
progress, and its read path returns ``count`` and ``fused`` as zero for an
entry whose ``pass`` differs. The growth lanes write ``pass`` with every grown
entry. The peeling engine's leaf and peeled maps are cleared by a pulse of its
late map clear one cycle after the flush, as after ``i_open``.

The growth engine keeps the defects of the load in a flop map of its own
(``defect_r`` in amb_grow_bitmaps). ``o_first_done`` starts a replay scan
(amb_grow_restore) that writes up to one defect a bank a cycle through the
load's defect port of the root table and the forest, from the second cycle
after ``o_first_done``, when the pass bit has already changed the tag. Each
bank walks its own part of the map row by row and skips rows in which it has
no defect, so the replay takes as many cycles as the busiest bank has defects
in the window, and one bank may write a node of a later row than another bank
in the same cycle. Pass 2 then starts with a second launch of the
growth and peeling engines once the replay has ended and every mark for the
type has landed. This launch resets the candidate, fresh, frontier and anchor
maps from the defect map, and resets the step, the pass count and the capped
flag as the first launch does. The zero map keeps the nodes of the load, and a
node that a mark gives a slot of weight 0 (only with W_c = 0) is added to it
while the marks land, so the zero-weight scan of pass 2 fuses those edges
first, in ascending node and slot order. A zero node whose marks are then
ignored because the list overflowed reports no edge, so it costs one scanned
group and changes nothing.

Every slot weight of the growth engine is formed in amb_grow_lane, which
serves the zero-weight scan, the limit scan and the growth scan. In pass 2,
with the list whole (``i_marked``), a space or BOUND slot whose mark bit is
set weighs min(w, W_c), and for BOUND the lower of the canonical qubit's
weight after its mark and the second qubit's weight after ``mark2``. Both ends
of a space edge hold the mark, so they agree, which ``a_both_ends_agree``
checks.

The mark unit applies marks (``i_apply``) from the end of the growth of pass 1
until pass 2 starts, and pass 2 waits for its ``o_landed``. Its written nodes
go to the zero map when W_c is 0, and its overflow flag clears ``i_marked``.

.. list-table:: Decoder outputs of a correlated window
   :header-rows: 1

   * - Output
     - Value
   * - ``o_passes``
     - growth passes of pass 1 at ``o_first_done``, and of both passes
       together from ``o_done`` until the next launch (saturating), which the
       reference model gives as the sum of ``TypePasses.passes``
   * - ``o_mark_cycles``
     - cycles in ``STATE_MARKS``, from the cycle after ``o_first_done`` to
       the second launch
   * - ``o_status``
     - with ``o_first_done`` the capped flag of pass 1, with ``o_done`` that
       of pass 2

The scrubber rewrites a word under the tag of pass 1 and never runs in
``STATE_MARKS``, and a tag returns only after 2^EPOCH_W windows with two tags
a window as with one, because the pass bit doubles the tags. The pass bit
returns to 0 with ``o_done`` as well as with the next open.

Every window owes ``SCRUB_QUOTA`` scrub steps, paid from its open in idle
cycles without a load and in ``STATE_PENDING`` before the launch. Once that
quota is paid, the decoder pays up to one quota of the next window in
advance, in idle cycles without a load and under the tag of the current
window. A decoder that finishes before the other type, or that was loaded
with gaps, then starts its next window without waiting for its scrub. Because a step can then carry a tag one window older than the
window it is paid for, the quota must cover a bank in 2^EPOCH_W - 2 windows
(55 words a window at d = 11, with 330 words a bank).
``a_scrub_first_pass`` checks that no scrub, clear or load defect write
happens under the tag of pass 2, ``a_quota_covers_bank`` that the quota
covers a bank in time, and ``a_scrub_ahead_bound`` and ``a_scrub_early_idle``
that an early scrub pays at most one quota ahead and only while idle.

.. list-table:: Assertions of the two passes
   :header-rows: 1

   * - Assertion
     - Module
     - Rule
   * - ``a_pass_change_idle``
     - amb_decoder
     - pass 1 ends only with the root table, the growth engine and the
       correction port idle
   * - ``a_second_only_correlated``, ``a_one_second_pass``
     - amb_decoder
     - a second pass only with correlation on, and never a third
   * - ``a_replay_between_passes``
     - amb_decoder
     - replayed defects only in ``STATE_MARKS`` and never with a load write
   * - ``a_restart_quiet``
     - amb_grow_bitmaps
     - the second launch meets no load, result or retired group
   * - ``a_bank_of_node``, ``a_start_idle``
     - amb_grow_restore
     - each replayed node belongs to its bank, and a replay starts idle
   * - ``a_replay_defect``
     - amb_grow_restore
     - each replayed node holds a defect of the map

The decoder testbench runs every window of its correlated tests in both passes
against the reference model (``make test TESTS='decoder.corr*'``). In the
``decoder.corr_marks*`` tests it sends the marks through ``i_mark``. In the
others it stands in for the mark unit between the passes: it sets the mark
bits by a read-modify-write through the node store's ports, adds the zero
nodes and holds the overflow, then pulses ``i_marks_end``, so the pass-2 logic
is checked apart from the mark unit.

The cost of the two passes at the decoder is measured on windows of
independent events with the reset table, where every pass-1 correction of the
window's own type marks its qubit with a probability of 0.7 and a few random
marks are added. The gap between the passes is the defect replay and the last
mark writes. Pass 2 is cheaper than pass 1 because the marked edges are
lighter, so fewer growth passes are needed.

.. list-table:: Mean cycles of the two passes (``make test TESTS='decoder.corr_timing_1pct,decoder.corr_marks_z_calib'``)
   :header-rows: 1

   * - Windows
     - Pass 1
     - Gap
     - Pass 2
   * - 1% events at d = 11, X graph, 200 windows
     - 1,278.4
     - 7.0
     - 1,034.2
   * - calibrated set at d = 3 to 11, Z graph, 104 windows
     - 1,053.8
     - 9.1
     - 788.2

The 1% windows take 2,319.6 cycles from launch to done on average, and 4,316 at
the 99th percentile. Each pass costs about what the single pass of
``decoder.timing_1pct`` costs on the same kind of window, so the decoder alone
misses the 600-cycle mean by about twice as much as that test does. The
targets with correlation on are measured at the top level with depolarizing
faults. It also checks every node
store read of pass 2 whose word no growth write of pass 2 has reached, where
``count`` and ``fused`` must read as zero. In ``decoder.corr_stale_x`` and
``decoder.corr_stale_z`` (plusarg ``+poison_stale``) it rewrites every
root-table word that still carries the tag of pass 1, in the first cycle of
``pass_r``, as a member of B's cluster. A find of pass 2 that took such a word
for current would then put its node into B and change the corrections. The
forest's words of pass 1 are neither rewritten nor checked.

Mark list and mark writes
~~~~~~~~~~~~~~~~~~~~~~~~~

amb_mark takes the marks of one decoder and sets their bits in its node
store. amb_mark_list holds the list, amb_mark_write reads the list and writes
the node store, and amb_mark_geom is the constant table that maps a qubit to
its nodes.

.. list-table:: amb_mark ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_launch``
     - in
     - a window starts: the list, the counts and the end flag are cleared,
       and ``i_enable``, ``i_layers`` and ``i_bottom_open`` are sampled
   * - ``i_enable``
     - in
     - correlation on for the window, else every mark is ignored
   * - ``i_mark_valid``, ``i_mark``, ``i_marks_end``
     - in
     - the decoder's mark ports
   * - ``i_apply``
     - in
     - the decoder's own growth of pass 1 has ended, so the node store ports
       are free
   * - ``o_landed``
     - out
     - ``i_marks_end`` has been seen and every accepted mark is written
   * - ``o_status``
     - out
     - ``applied`` (at least one mark accepted and no overflow) and
       ``overflow``, valid from ``o_landed`` until the next launch
   * - ``o_acc_*``, ``i_acc_rdata``
     - 
     - node store ports of the four banks, shared with amb_grow in the decoder
   * - ``o_node_valid``, ``o_node_addr``
     - out
     - the nodes written in this cycle, one per bank (the zero set of pass 2
       takes them when W_c is 0)

The list is a 256 x 12 amb_ram_2p, written at its tail by each accepted mark
and read at its head by amb_mark_write. A mark is accepted when correlation is
on, its layer holds nodes of the type and fewer than 256 marks have been
accepted in the window. The next mark that would be accepted sets the overflow
flag instead, and from then on the list takes nothing and is no longer read.
Every mark can therefore arrive in the cycle after the one before, and a list
that fills before ``i_apply`` never loses one.

amb_mark_geom is generated by ``rtl/gen/gen_mark_geom.py`` from the plaquette
layout of the code, and the generator's ``--check`` option compares it with
the committed file. The mark_geom.model test reads every entry of both types
at every distance and compares it with the reference model's geometry.

.. list-table:: amb_mark_geom entry (``mark_geom_t``)
   :header-rows: 1

   * - Field
     - Contents
   * - ``pair``
     - the qubit lies between two ancillas of the type
   * - ``second``
     - a boundary qubit that is not the canonical one of its ancilla
   * - ``anc[2]``
     - the two ancillas, lower index first, or the one ancilla in
       ``anc[0]``
   * - ``slot[2]``
     - the slot of the edge at each ancilla, BOUND for a boundary qubit

amb_mark_write is a pipeline that never stalls behind its first stage.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - fetch
     - reads the list head while ``i_apply`` is high and the issue stage is
       free
   * - issue
     - looks the qubit up and reads each node on port 0 of its bank. Two
       nodes on one bank take two cycles, every other mark one
   * - merge
     - sets the mark bit (``mark[slot]``, or ``mark2`` for a second boundary
       qubit) on the read entry
   * - write
     - writes the entry back on port 1 of its bank

A mark therefore lands four cycles after it is fetched, and marks stream at
one a cycle. Two marks on one node back to back would lose the first
one's bit, because its write lands in the cycle of the second read or after
it. The merge stage compares the node with the entries of the write stage and
of the write one cycle earlier, and takes the newer of the two that match in
place of the read data, so two, three or four marks on one node in
consecutive cycles all land. Only mark bits change while marks are written,
so an entry read from the store is otherwise the growth engine's last write,
and a stale entry reads as the default with no mark.

In the decoder, amb_mark drives a node store port in a cycle where the growth
engine does not, which an assertion checks, and ``i_apply`` is high in the
drain and peel states of a window. The mark.x and mark.z tests drive amb_mark
on amb_graph against the model's marks of random window pairs at d = 3, 7
and 11, with marks before and after ``i_apply``, two to four marks on one node,
pairs on one bank, both qubits of every two-qubit boundary slot in both
orders, dropped marks, lists of 256, 257 and 296 marks, and a window
abandoned while its marks land. The bench reads every word of the store after
``o_landed`` and compares the whole entry. At d = 11 and 10% density, 92
marks on 148 nodes landed 109 cycles after ``i_apply`` in mark.x (make test
TESTS=mark.x).

The marked qubit of a boundary correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass-1 correction on a boundary slot with two qubits must name the qubit
whose weight after its flags set the slot's weight, and the canonical one on a
tie. amb_grow_lane knows which qubit set the weight when it grows the slot, and
amb_grow_post reports such a fusion with the tree-edge code
``SLOT_BOUND_SECOND`` (7) in place of BOUND when the second qubit is strictly
lighter and amb_grow's ``i_mark_second`` is high. The root table and the forest
carry the code unchanged, and amb_peel_lane turns it into a SPACE correction
on the second boundary qubit, the highest boundary corner of the ancilla. The
report order treats the code as BOUND. With ``i_mark_second`` low, no tree edge
takes code 7, so the corrections of pass 2 and of correlation off are those of
version 1.1. The decoder drives ``i_mark_second`` from ``mark_qubits``. The
decoder.mark_qubits tests force it high and compare the corrections with the
model's marked qubits (random calibrated tables, both weight orders of a
two-qubit boundary slot, and boundary slots of weight 0).

Graph store
~~~~~~~~~~~

amb_graph keeps one ``node_entry_t`` of 62 bits per node in four banks. The
entry holds flag codes, not weights, so a table copy never touches the node
store.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - ``epoch``
     - 61:59
     - window tag
   * - ``pass``
     - 58
     - pass that wrote the growth fields
   * - ``mark2``
     - 57
     - mark of the second boundary qubit
   * - ``mark[5]``
     - 56:52
     - mark of each space slot and of BOUND (its canonical qubit)
   * - ``defect``
     - 51
     - detection event after the carry XOR
   * - ``code[7]``
     - 50:37
     - flag code of each slot, 2 bits, slot 0 at the bottom
   * - ``code2``
     - 36:35
     - flag code of the second boundary qubit
   * - ``count[7]``
     - 34:7
     - growth count of each slot, 4 bits, 0 to 15
   * - ``fused[7]``
     - 6:0
     - fused flag of each slot

A space slot takes the space code of its data qubit in the layer, BOUND the
code of the canonical boundary qubit and ``code2`` that of the second one,
DOWN the time code of the layer below and UP the time code of its own layer.
The default entry of a stale tag has every code normal, counts 0, no
fusion, no mark and ``pass`` 0. For an ancilla with one boundary qubit, ``code2`` must not lower the
BOUND weight. Normal and a copy of the BOUND code both serve, because the row's
``second`` then equals ``slot[BOUND]``.

Where a slot's weight is needed, it is formed from the code and the node's
row of ``i_weights`` as ``flag_weight(code[s], row.slot[s])``, and for BOUND
as the lower of ``flag_weight(code[BOUND], row.slot[BOUND])`` and
``flag_weight(code2, row.second)``. ``flag_weight`` in amb_pkg gives 0 for
erased, (w >> 1) + w[0] for leaked and w for normal. At load, amb_graph raises
``o_node_zero`` for a node with any existing slot of weight 0, from a flag or
from the table, and the decoder fuses those edges at load in ascending (node
address, slot) order. A table weight of 0 gives a zero slot with every code
normal, so the check covers every node of a layer, not only the nodes that
the load writes.

An accepted layer is captured whole, and the groups of four ancillas that need
a write are found from the captured registers in the first cycle of the
layer's scan. The load port reaches registers through their load enable, and
only the OR of the space codes is formed in front of them. It is captured with
the layer as a flag that marks every group, because the same OR of the
captured codes would stand in front of the first group pick. The time codes of
the layer below are marked absent by a flush rather than cleared.

The write stage takes the row and column of each ancilla of the picked group
from a table that holds every group at each row width, so only a multiplexer
follows the group pick. The table is built from the same arithmetic as
amb_geom_locate and geom_step. The stage also keeps a register copy of which
weights of each ``i_weights`` row are 0, refreshed in every cycle, and forms
``o_node_zero`` from it. The copy is one cycle behind the port. This is
harmless because the table changes only before the window takes it, and no
layer is loaded until then.

Growth passes
~~~~~~~~~~~~~

With weights up to 15, growing one unit round per pass would multiply the
passes by the weight scale. amb_grow therefore advances Δ_k unit rounds in
pass k, k = 1, 2, and so on. front(k) is the set of nodes of the clusters
that are active at the start of pass k, after every union of pass k-1, and
front(0) is empty. G(k) is the union of front(k-1) and front(k). With the
counts c after pass k-1 (c of B is 0), every unfused edge e = (x, y) with at
least one end in G(k) has r = w - c_x - c_y remaining half-edges and a limit.

.. list-table::
   :header-rows: 1

   * - Ends of e
     - limit(e)
   * - both in G(k), neither is B
     - ceil(r/2)
   * - far end B or not in G(k)
     - r

Δ_k is the smallest limit, and at least 1. In pass k every node of front(k)
adds Δ_k to the count of each of its unfused slots, a count stopping at the
edge's weight. The edges with c_x + c_y >= w (c_x >= w for an edge to B) are
then fused and reported in ascending (reporting node, slot) order, which is
the batch that unit round Δ_1 + ... + Δ_k reports under the Decode order of
the interface specification.

The passes give exactly the fusions, report order, unions, forest and
corrections of unit rounds. Suppose that they have matched unit rounds up to
round T = Δ_1 + ... + Δ_(k-1), so the counts and clusters agree and the nodes
that grow in round T+1 are exactly front(k). As long as no edge fuses, no
union happens and activity stays fixed, so by round T+m every node of front(k)
has added m to each of its unfused slots. An edge with both ends growing then
fuses only once 2m >= r, that is m >= ceil(r/2), an edge with one end growing
only once m >= r, and an edge with no growing end does not change. Every
limit is at most that bound, because an end in G(k) that does not grow only
lowers a limit from r to ceil(r/2). No edge therefore fuses in rounds T+1 to
T+Δ_k-1. In round T+Δ_k the counts equal those after pass k, the same edges
fuse, and each has the same reporting node (the end in front(k), or the lower
address when both grow), so the reports, their order and the unions are
those of the round. Induction over k completes the argument. Because
Δ_k <= r for every edge of a growing node, c_x + Δ_k <= w - c_y, and the stop
at the weight never acts.

Counting the nodes of front(k-1) as growing can only shorten a step. It lets
the limits of those nodes be formed in pass k-1, right after their own
growth, when the activity of their far ends in pass k is not yet known.

A pass starts with the activity queries. A node's activity changes only when
a union joins its cluster to another, so the queries of pass k ask only for
the candidates that a union of pass k-1 may have changed, and every other
candidate keeps its bit of front(k-1) (see `Activity kept across passes`_).
The active ones form front(k), while front(k-1) is kept in a second bitmap.
The queries must follow the last union of pass k-1, because a union reported
late in the pass by a node of a higher row can change the cluster of a node in
a lower row. The query scan is therefore started when the phase begins, and
its groups are sent only once the result of every union of the pass is back.
Until then it finds its first group from the rows as they stand. Only the
classes joined by the unions can change those rows, so the scan starts again
in the cycle after they change. Its first group then waits at the scan output
and is sent two cycles after the last union result, from the registered end
of the settle. A query group
takes the lowest candidates of one row, up to LANES of them.

While the results come back, a limit scan reads the nodes of front(k) that
were not in front(k-1) and forms the limits of their unfused edges. Results
return in request order, so a row can be scanned as soon as the row above it
has all its results. One limit scan runs in each pass. It starts at the first
row that is ready, and at the end of the ready rows it waits for the next one,
so only the last rows of the scan run after the queries. It reads the busy
flags of its rows from a register a cycle behind the results, which is exact
because a row joins the scan only once it is final. The
growth scan of pass k-1 has already formed the limits of every edge of
front(k-1) from the counts after its own step. A limit is kept as a 15-bit
thermometer mask, and Δ_k is the lowest set bit of the OR of all masks, or 1
when no edge sets one. The limit scan stops early once an edge limits the step
to 1. In the first pass no far end is read, because no edge has grown.

The growth scan of pass k starts in the cycle of the last activity result,
behind any limit scan that is still running, so its first group waits at the
scan output when Δ_k is known. When no candidate needs a query, the engine
goes from the last union result straight to the growth scan.

In the growth scan each lane adds Δ_k to every unfused count of its node. The
lower end of an edge that grows from both ends decides the fusion and reports
it, and the upper end must reach the same verdict. When both ends are in one
group, both lanes read the entries from before the pass. When the lower end
was in an earlier group, the upper end takes the lower end's entry after its
growth, whose fused flag already holds the verdict: from that group while it
is still in flight (`Growth pipeline`_), and from the node store once it has
written. The weight of a slot is formed in the lane from the node's flag codes
and the expanded row of its ancilla, registered with the group. The lanes, the
frontier scan and the merge of the lane reports keep the canonical order of
version 1.0.

``o_passes`` counts the passes of the window in progress and holds the count
of the last window from ``o_done`` until the next launch. The reference model
counts passes with the same rule, so the decoder's pass count of every window
must equal the model's.

Activity kept across passes
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The root table reports with every union that joins two clusters whether one
of them was active and whether one was inactive, where B and a lone node
without a defect count as neither (``o_res_joined``, of type ``joined_t``).
The growth engine collects both flags over the unions of a pass, from the
start of its growth scan until the last union result is back, and marks a node
as fresh when its candidate bit is set in the pass. Pass k then queries a
candidate again when one of these holds:

* it is fresh,
* it is in front(k-1) and a union of pass k-1 joined an active cluster,
* it is not in front(k-1) and a union of pass k-1 joined an inactive cluster.

Every other candidate keeps its bit of front(k-1), which is the activity that
a query would return. Take a candidate n that is not fresh. It was queried in
an earlier pass, so its bit of front(k-1) is the activity of its cluster C at
the start of pass k-1 (by induction over the passes). If no union of pass k-1
joined C, the activity is unchanged. Otherwise take the first union that
joined C. No union had changed C before it, so C entered it with the activity
that front(k-1) holds for n, and that union set the flag of n's class, so n is
queried again. A lone node without a defect is never a candidate that has been
queried, because a node becomes a candidate through its defect or through a
fusion, and the union of that fusion joins it to another cluster before any
query. B holds no candidate, because a query that finds B clears the node's
candidate bit.

An odd capped cluster is inactive. The anchors and the capped flag are
therefore rebuilt from the results only when a union of the pass joined an
inactive cluster, and are kept otherwise. A pass in which no union joined two
clusters queries nothing.

The engine asserts that an activity result comes only after every union of
the pass, and only for a node that the rules above query. The decoder and
growth testbenches also check every frontier against the root table's words:
when a growth scan starts and when growth ends, each candidate's bit must equal
the activity of its cluster, no candidate may be a lone node without a
defect, and the anchors must equal the roots of the odd capped clusters.

Pass profile
^^^^^^^^^^^^

The decoder and growth testbenches end with a profile of the growth engine's
busy cycles, by pass and over the run. Every busy cycle of a pass falls in one
class.

.. list-table::
   :header-rows: 1

   * - Class
     - Cycles counted
   * - Activity queries
     - from the first query group that the root table takes until the last
       result is back
   * - Limit scan
     - the limit scan still running once every activity result is back
   * - Growth scan
     - a growth group at the scan output or in the read or write stage
   * - Union stall
     - the growth scan's reports waiting for the root table to take them
   * - Phase change
     - no phase has work: a scan starting, the unions of the last reports
       draining before the first query, and the cycle that picks the next
       phase

The zero-weight fusion is counted once a window. The last activity queries of
a window find no active cluster and start no pass, so the profile gives them
apart and also shares them over the passes of the run. The nodes a cycle are
the nodes grown over the cycles of the growth phase.

The table gives the pass at d = 11 with the last activity queries shared
over the passes. The 1% calibrated run uses a table of scale 2 from error
rates spread over a decade (weights 8 to 13). The runs are ``make test
TESTS=decoder_budget_calibrated_1pct``, ``decoder_budget_1pct`` and
``decoder_budget_10pct``, each a run of the growth testbench with four lanes,
with 9.95, 2.90 and 4.67 passes a window and 2.0 cycles a window of
zero-weight fusion. The profile also counts the queried nodes whose cluster
no union changed since their last query.

.. list-table::
   :header-rows: 1

   * - Figure
     - 1% calibrated
     - 1% reset
     - 10% reset
   * - Query groups a pass
     - 7.8
     - 12.8
     - 65.4
   * - Queried nodes a pass (in a cluster that no union changed)
     - 16.5 (3.5)
     - 26.4 (3.1)
     - 223.9 (70.7)
   * - Activity queries, cycles a pass
     - 15.2
     - 21.7
     - 86.5
   * - Limit scan
     - 2.3
     - 6.7
     - 0.0
   * - Growth scan
     - 20.3
     - 20.5
     - 83.0
   * - Union stalls
     - 0.0
     - 4.9
     - 77.3
   * - Phase changes (of which union drain)
     - 11.6 (7.7)
     - 15.9 (11.8)
     - 23.2 (18.1)
   * - Total, cycles a pass
     - 49.4
     - 69.7
     - 270.0
   * - Nodes a cycle in the growth scans
     - 0.57
     - 0.43
     - 0.44
   * - Mean decode, cycles a window (the longest)
     - 542.2 (1,507)
     - 260.0 (595)
     - 1,626.3 (2,030)

Query groups take one row each, because a group of two rows would need a
second row search and a row for every lane in the frontier scan.

The activity queries are the largest fixed cost of a pass, and three
features keep them short. The class rule of `Activity kept across passes`_
halves the queried nodes at 1% with the calibrated table. The root table
holds eight query groups in flight, which matters at 10%, where the groups
would otherwise queue for a free slot. The phase changes hold the start of
the growth scan, which runs behind the last activity result and the limit
scan, and a part of the start of the query scan, which waits at its first row
for the unions to settle.

The engine runs one limit scan a pass, which waits for its rows, and finds
the first query group while the unions drain. The limit scan of pass 1
takes 11.2, 7.0 and 0.0 cycles in the three runs of the table above.

The first query group is sent one cycle after the settle. A group sent in the
settle cycle itself would gain 0.7 cycles a window at 1% calibrated, because
the root table is mostly not ready in that cycle, and it would put the union
counters on the request path into the root table.

Three steps toward a cheaper pass were weighed and left out, or kept as they
were, by the figures above:

* Queries only for the nodes whose cluster a union changed, from a root kept
  for every candidate. The class rule already queries only 3.5 more nodes a
  pass than this exact rule at 1% with the calibrated table, about one query
  group, or 1.5 of 60.8 cycles. The exact rule needs the root of each of
  1,408 nodes (11 bits, 15,488 bits a type) and a read of that root for every
  candidate, at one group a cycle like the query that it saves. At 10% it
  would drop 70.7 of 223.9 nodes, but the queries there take 79.7 of 383.1
  cycles a pass, behind the union stalls and the growth scan.
* A limit scan that does not wait for the activity of the row above. It
  overlaps the queries row by row. What runs after the last result (4.6
  cycles a pass at 1% calibrated) is mostly the first pass (33.0 cycles of
  its window), where every defect is new and the limit scan is held to one
  group in three cycles by the read stage, not by the queries.
* A query that enters the root table before the last union of the pass. The
  union drain (3.1 cycles a pass at 1% calibrated) remains, because a query
  must see every union of the pass.

Growth engine modules
~~~~~~~~~~~~~~~~~~~~~

amb_grow is split along its pipeline. The control part runs the passes and
offers groups of up to LANES nodes of one row. The read stage takes a group,
finds the far end of every slot and reads the node store, with up to four
groups in flight. The write stage grows the oldest group in the lanes, writes
the entries back and queues the fused edges for the root table. Every group
retires into the control part in the order in which it was taken, and the
control part updates the candidate bitmap and the step limit from that
record.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - amb_grow
     - top of the engine, wiring only, with amb_grow_ports, which gives the
       node store's eight ports to the write stage's writes first and then to
       the read stage's reads
   * - amb_grow_ctrl
     - phase sequence, the frontier scan (amb_grow_iter), activity queries
       and the count of their results, the root-table request mux, the group
       offer with the weight rows of its ancillas, the shape of the code,
       pass count, status
   * - amb_grow_limit
     - limit scan (a second amb_grow_iter) and its final rows, the merge of
       the retired step limits and the step of the pass
   * - amb_grow_bitmaps
     - zero, candidate, fresh, frontier and anchor bitmaps, their updates
       from the load, the activity results and the retired groups, and the
       rows that each scan reads
   * - amb_grow_read
     - read stage: the ring of groups in flight, far ends of every slot
       (amb_grow_slots), the group's expanded weights, node store reads of the
       two oldest groups, captured read data and forwarding
   * - amb_grow_post
     - write stage: growth decision of each lane (amb_grow_lane), node store
       writes, the retire record, and the report queue that merges the lane
       reports into union requests

The control part and the pipeline meet only at the signals below. The
pipeline takes a group in the cycle in which both ``group_valid`` and
``group_take`` are high, and it retires every group it takes exactly once, in
take order.

.. list-table:: Control to pipeline
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``group_valid``, ``group_take``
     - 1, 1
     - group offered, and taken by the read stage (from the pipeline)
   * - ``group_row``, ``group_lane``, ``group_anc``
     - LAYER_W, LANES, LANES × ANC_W
     - row, used lanes and the ancilla of each lane, ascending by lane
   * - ``group_weight``
     - LANES × cal_row_t
     - expanded weight row of each lane's ancilla (the row of ancilla 0 for
       an unused lane)
   * - ``group_zero``, ``group_limit``, ``group_grow``
     - 1 each
     - kind of the group: zero-weight fusion, limit scan or growth scan
   * - ``group_first``
     - 1
     - the group belongs to the first pass, so no far end has grown
   * - ``geom``, ``first_layer``, ``top_layer``, ``bottom_open``,
       ``top_open``
     - 
     - shape of the window and the code, constant during a window
   * - ``front``
     - MAX_LAYERS × ANC_SLOTS
     - growing nodes as the slot lookup sees them: front(k), and front(k-1)
       as well while limit groups are offered
   * - ``step``
     - WEIGHT_W
     - Δ of the pass, constant while a growth group is in flight
   * - ``scan_start``
     - 1
     - pulse at the start of the zero-weight scan and of every growth
       phase, before the phase offers its first group
   * - ``union_ready``
     - 1
     - the root table takes the union request, never in the query phase

.. list-table:: Pipeline to control
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``retire_valid``
     - 1
     - one cycle per group, in take order
   * - ``retire_zero``, ``retire_limit``, ``retire_row``, ``retire_lane``,
       ``retire_anc``
     - 
     - the group's kind, row, lanes and ancillas as taken
   * - ``retire_report``
     - LANES × SLOT_COUNT
     - edges that the lane fused and reports (in a zero group, the weight-0
       edges that it reports)
   * - ``retire_settled``
     - LANES
     - the lane's node has no unfused slot of nonzero weight left
   * - ``retire_boundary``, ``retire_far``
     - LANES × SLOT_COUNT, LANES × 4 × ANC_W
     - far end of each slot is B, and the far ancilla of each space slot
   * - ``retire_limit_mask``
     - LANES × 15
     - step limits of the lane's unfused edges, bit j for a step of at most
       j + 1
   * - ``pipe_idle``
     - 1
     - no group in the read or write stage and no report queued
   * - ``union_valid``, ``union_lane``, ``union_u``, ``union_v``,
       ``union_slot``
     - 
     - up to LANES fused edges in canonical order, which the control part
       passes to ``o_req_*`` outside the query phase

The candidate bitmap and the step limit depend only on the retire records
and their order, so the control part needs no view of the stages. The
control part changes phase only while ``pipe_idle`` is high and no limit merge
is pending.

The control part registers the distance before its own lookup of the code
shape. Synthesis would otherwise merge that shape register with the graph
store's, which has the same input, and the merged register sits far from
the scans in the decoder's layout. The copy lags a change of the distance by
one cycle. The distance changes only while the instance is disabled, and
``a_distance_settled`` checks that it has been stable for two cycles at every
launch.

Every row index into the bitmaps and every ancilla index into the weight
rows is held inside its array. A row past the window's rows, such as the row
of B, writes no bit, and a weight row is picked by a one-hot select that has
no term past the last ancilla. The growth engine's reference for the
equivalence check then holds no open value.

Scan and weight paths
^^^^^^^^^^^^^^^^^^^^^

A few registers of the control part drive every bit of the bitmaps' rows or
every lane's weight select. In the decoder's layout their buffer trees
spread over the whole block, so these registers are kept off the deep part
of the paths that they feed. None of the changes below moves a result by a
cycle.

- amb_grow_iter finds the next row with work from one busy flag a row, which
  its caller forms. amb_grow_bitmaps reduces each bitmap to its busy flags
  first, and only then selects by the scan kind and by the classes joined
  (``i_joined_active``, ``i_joined_inactive``). The kind still selects the
  row bits themselves, but these meet the row search only at its last mux.
- The ancilla slot mask (``anc_mask_r``) is a register copy of the compare
  with the code shape. The shape changes only while the instance is
  disabled, so the copy is current from the first scan of every window
  (``a_anc_mask_current``).
- A take from the pipeline or the root table selects the scan's next mask
  last, because the root table's ready follows the decoder's load port.
- Each scan keeps a one-hot copy of its group's ancillas next to the
  ancilla numbers (``o_anc_hot``). The control part looks up the weight rows
  for the frontier scan's group and for the limit scan's group, and
  ``group_limit_r`` selects between the two looked-up rows
  (``a_group_weight``).

Growth pipeline
~~~~~~~~~~~~~~~

The read stage holds the groups in flight in a ring of four entries. A group
is taken in the cycle in which it is offered and the ring has a free entry.
Its slots, far-end addresses and weights are registered in the entry with a
read request for every far end that the lanes need and for the node itself.
From the next cycle the two oldest groups with requests left issue them.
amb_grow_ports gives each bank's two ports to the write stage's writes first,
then to the oldest group's reads and then to the second's, in lane and slot
order. A read returns one cycle after its grant and is registered through the
bank and port mux alone. A far end keeps only the count and the fused flag of
the slot that points back.

The oldest entry moves to the write stage once all its reads and forwards are
in and the write stage is free. Groups therefore compute, write and retire in
take order, which is the scan order. The retire record is registered, so a
group retires into the control part one cycle after it computes, and
``pipe_idle`` stays low until then. The write stage writes the grown entries
back and moves the group's fused edges, in (node, slot) order, into a report
queue of 4 × LANES entries. Up to LANES reports from the head of the queue go
to the root table in one request, so the reports of several groups can share a
request. The root table's cost per request hardly depends on its number of
lanes.

.. list-table::
   :header-rows: 1

   * - Stage
     - Holds
     - Leaves when
   * - Take
     - the offered group and its slot lookup
     - the ring has a free entry
   * - Issue
     - the reads of the two oldest groups that are not yet granted
     - every read of the group is granted
   * - Return
     - reads granted in the cycle before, and forwards not yet taken
     - the data is captured and every forward is taken
   * - Compute
     - the oldest entry, through the lanes
     - the write stage is free
   * - Write
     - the grown entries and the group's reports
     - every write is granted and every report is queued
   * - Report queue
     - fused edges in canonical order
     - the root table takes them

From take to compute a group needs at least three cycles, so four entries let
the ring take a group every cycle when the ports allow.

The root table resolves at most one request of up to four fused edges every
two cycles, while a 10% window reports about two fused edges for every node it
grows. In dense passes the report queue then fills and holds the ring back.
The growth scans reach 0.43 nodes a cycle in 1% windows and in 10% windows
(``make test TESTS='decoder_budget_1pct,decoder_budget_10pct'``).

Hazards
^^^^^^^

A node that an earlier group will write can be read by a later group while
the earlier one is still in flight. In a growth scan that node is a grower
below the reader, and the reader needs its entry after growth. Every read of
the offered group is therefore compared at the take with the nodes of every
group in flight that writes (the growth groups in the ring and in the write
stage). The compare uses the writer's own far-end addresses, which point back
at the offered group's nodes, so the offered group's slot lookup stays off the
path. A match marks the read as forwarded from that group and lane, and no
node store read is issued for it. The youngest match wins. A write stage that
leaves in the take cycle has written its entries, so a read issued in a later
cycle sees them in the node store.

Because the control part changes phase only when the pipeline is idle, every
writer in flight is an older group of the same growth scan, and so a grower
below the reader. The compare therefore covers the far ends of the space
slots and of the slot below. The reader's own node and the far end of its
slot above are never written by a group in flight. The read stage asserts
this (``a_own_not_in_flight``, ``a_above_not_in_flight``) together with
``a_one_scan_in_flight``, so a change of the control part that overlaps two
scans fails the tests instead of reading a stale entry.

A forwarded read is taken from the write stage's registers in a cycle in which
the write stage holds the writer. Because groups compute in order, the writer
always reaches the write stage before the reader computes and stays there for
at least one cycle. The write stage names its group by ring index. An index
can be taken again while its old group is still in the write stage only when
the ring is full, and no group is then taken until that group has left, so a
forward never meets the wrong group.

.. list-table:: Source of each node the lanes read
   :header-rows: 1

   * - Node
     - Source
   * - Grower below in the same group (peer)
     - node store, the entry before the pass
   * - Node that an older group in flight writes
     - that group's entry after growth, forwarded
   * - Any other node
     - node store
   * - The group's own nodes
     - node store, because no group in flight writes them

A read and a write of one word never meet in one cycle. Every read of a node
with a write in flight is forwarded, and a group that is older than the
writer has finished its reads before the writer computes.

The control part changes phase only when the pipeline is idle, which includes
an empty report queue, so the activity queries of the next pass follow the
last union of the pass.

Order and verdicts
^^^^^^^^^^^^^^^^^^

The pipeline gives each lane the same inputs as a design that holds one group
until it has written. During a growth scan only growing nodes are written, each
by its own group. A grower above the reader or in the same group has not yet
computed, so the node store still holds its entry from before the pass. A
grower below in an earlier group has computed, and its entry after growth is
either still in flight, where it is forwarded, or already written. A node that
does not grow keeps its entry through the scan. The lanes therefore reach the
same fused flags, counts, reports and limits as in version 1.1, and both ends
of every edge reach the same verdict.

Groups retire in take order, so the candidate bitmap and the step limit see the
same sequence of records. The report queue is first in, first out, so the root
table receives the fused edges in the canonical order of version 1.1. Only
their division into requests changes, and the root table resolves a request in
lane order as if its unions came one at a time, so the unions, the tree edges
and the forest are unchanged.

Assertions
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Rule
   * - ``a_read_not_in_flight``
     - amb_grow_read
     - no node store read is granted for a node that an older group in the
       ring or the group in the write stage writes
   * - ``a_forward_right_node``
     - amb_grow_read
     - a forward takes the entry of the node that it reads
   * - ``a_forward_source_live``
     - amb_grow_read
     - a pending forward names an older writing group that is still in
       flight
   * - ``a_head_forwards_served``
     - amb_grow_read
     - when the oldest group has all its reads, the write stage holds every
       group that it still waits for
   * - ``a_forward_lower_grower``
     - amb_grow_read
     - only a growth group forwards, and only the far end of a grower below
       it that is not in its own group
   * - ``a_own_not_in_flight``, ``a_above_not_in_flight``
     - amb_grow_read
     - at a take, no group in flight writes the offered group's own node or
       the far end of its slot above
   * - ``a_one_scan_in_flight``
     - amb_grow_read
     - every group in the ring belongs to the scan and kind of the offered
       group
   * - ``a_report_order``
     - amb_grow_post
     - the reports of one scan reach the root table in strictly ascending
       (reporting node, slot)
   * - ``a_no_read_during_write``
     - amb_grow_ports
     - no bank reads and writes one word in the same cycle

Root table
~~~~~~~~~~

amb_root keeps one entry per node in four banks, split by the low two bits of
the node address. An entry holds the window tag, the parent and, for a root,
the cluster's size, parity and capped flag. B is not stored. A parent equal
to B ends a find at B, which is always a root. The root table is built from
eight modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - amb_root
     - request intake, correct stage and result register
   * - amb_root_maint
     - clear pass, defect writes and scrubber
   * - amb_root_find
     - the find stage, which walks the ends of up to ``FIND_SLOTS`` requests
       at once, shares walks and captures path compression
   * - amb_root_touched
     - the table of touched roots, its lookup for the correct stage and the
       landing stamps
   * - amb_root_writes
     - the write buffer of the resolved unions
   * - amb_root_banks
     - the four two-port banks and the allocation of their ports
   * - amb_root_resolve
     - applies a request's unions in lane order and keeps its union record
   * - amb_root_query
     - activity queries, up to eight groups in flight, and a cache of the
       roots found since the last union

Stages
^^^^^^

A union request passes through five stages, and requests leave every stage
in the order in which they were taken.

.. list-table::
   :header-rows: 1

   * - Stage
     - Holds
     - Leaves when
   * - Entry
     - one request, as it came from the port
     - a find slot is free or the oldest request leaves the find stage
   * - Find
     - up to ``FIND_SLOTS`` requests, oldest in slot 0, each with its
       2 × LANES ends walking to their roots
     - every end of the oldest request had its root in the cycle before, and
       the correct stage was empty at the start of the cycle
   * - Correct
     - one request, with its found roots looked up in the table of touched
       roots and registered, while the resolve holds the request before
     - the resolve is empty or fires
   * - Resolve
     - one request, for two cycles (first half, then fire)
     - the result register is free and the newer write buffer row is empty
   * - Write buffer
     - the winner and loser entries of the last resolved requests
     - every write is granted or replaced by a newer one

A request from the port is registered in the entry stage before its nodes
are compared with the ends in flight, so the port sees only that register.
The port is ready while the entry register is empty or the find stage has a
free slot. The find stage takes the entry's request in every cycle in which
it holds fewer than ``FIND_SLOTS`` (parameter, default 4) or its oldest
request leaves, into the first free slot. When the
oldest request moves on, the other slots move down by one, so slot order is
age order. Every used end walks at once, one bank read a step, and a step
costs two cycles (the grant, then the cycle in which the data is registered).
The window tag of an entry read is compared as the entry is registered, and
so are its parent against the end's node and against B. The next step
therefore starts from registered flags (``u_find.end_stale_r``,
``end_last_r`` for the end of the walk, ``end_edge_r`` for a parent equal
to B) and from the registered address of the next read (``end_next_r``),
and not from the compares. An end that is two or more steps from its root is compressed in the
cycle after its root is found, when the port is free, by writing the root as
its parent. A compression that does not get a port is dropped.

An end shares a walk instead of reading the banks when an earlier end has the
same node. An end whose node equals that of an earlier end of its own request
follows the first such end and copies its root, walk stamp and walk flag when
that walk ends, which is always before the request leaves the find stage. An
end of a new request whose node equals that of a finished end of an older
request in the find stage, which made the walk itself (``end_own_r``), copies
that end's root, stamp and flag when it is taken. An end never shares the walk
of a request that has left the find stage. A copy is never copied again,
because a chain of copies would keep a walk stamp alive after the request that
walked has left, and the table of touched roots could then overflow.

The found roots of the oldest request are compared with the keys of the
table of touched roots in every cycle in which the request is done, and the
hits are registered. The correct stage loads a request that was done and in
slot 0 in the cycle before, so it only selects the rows that hit and moves
the result through the record not yet applied. The request's walks are still
in the find stage when the keys are compared, so every row that the hits name
is still held in the next cycle. A record applied in the cycle of the compare
is compared at the row that it takes. The correct stage loads only when it was
empty at the start of the cycle. A request whose resolve is empty or fires in
the cycle of its load (``correct_skip``) goes straight into the resolve's
registers with the roots of the lookup, and the correct stage stays empty.
A request that finds the resolve idle therefore fires three cycles after it is
done instead of four. The resolve's registers select the correct stage's
contents on ``correct_valid_r``, a register, so the lookup gains only one
multiplexer in front of ``resolve_root_r``.
Request i therefore enters the correct stage or the resolve only after request
i-2 has fired, so the record
of every union before i-1 is either applied to the table or registered as the
record not yet applied, and the lookup sees it. The resolve then corrects the
roots for the unions of request i-1 alone, as in version 1.1, so its path
does not grow. A lookup result that already follows those unions is not moved
again, because a final root of request i-1 maps to itself. The correct stage
and the resolve each take one request every two cycles, which is the ceiling
of the root table.

The resolve stage takes two cycles, the first two lanes in the first and the
other lanes in the second, and the second half starts from roots that have
followed every union of the first. Within a request, a lane whose root an
earlier lane has just changed sees that change, so two lanes that merge into
one root in one cycle give the result of the first lane's union followed by
the second. When the request fires, its lane results go to the result
register, its entry writes to the newer write buffer row, and its union record
to ``u_resolve.link_last_r`` and ``u_resolve.closed_last_r``. The record holds,
for each lane, the loser, the winner and the root that the winner ends at
after the later lanes of the request. ``record_valid_r`` marks it as not yet
applied in the next cycle, in which the table applies it.

Touched roots
^^^^^^^^^^^^^

A walk that read an entry before a union's write landed returns a root that
misses that union, and with several requests in flight that can be any union
resolved after the walk's first read. The table of touched roots holds, for
every root that a recent union made lose or win, the root it belongs to now
and that root's size, parity and capped flag. It is kept in rows, one row for
each resolved request with at least one union, so a row is written whole from
the record.

.. list-table:: Fields of amb_root_touched (R = ``TOUCHED_ROWS`` rows)
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``row_valid_r``
     - R
     - the row is in use
   * - ``row_link_r``
     - R × LANES
     - the lane's union joined two clusters, so its two keys are valid
   * - ``row_loser_r``, ``row_winner_r``
     - R × LANES × ADDR_W
     - the keys: the loser and the winner of the lane's union
   * - ``row_root_addr_r``, ``row_root_size_r``, ``row_root_parity_r``,
       ``row_root_capped_r``
     - R × LANES
     - the current root of both keys of the lane, with its size, parity and
       capped flag
   * - ``row_landed_r``
     - R
     - every write of the row's request has been granted or replaced
   * - ``row_stamp_r``
     - R × STAMP_W
     - the landing stamp of the row's last granted write
   * - ``stamp_r``
     - STAMP_W
     - the landing counter

In the cycle after a fire the record is applied. Every valid lane of every
row whose current root is the loser or the winner of a lane k of the record
takes the root that lane k ends at, the lowest such k first, and the record
becomes a new row, in the row that was the first free one at the fire. The
same key can then be held by two rows, and both give the same current root.

The landing counter ``stamp_r`` counts the cycles in which a buffered write is
granted. A write granted in a cycle stamps its row with the counter's value in
that cycle, and the counter advances at the end of it. An end records the
counter in the cycle of its walk's first read grant (``end_stamp_r``, with
``end_walked_r`` set), so an end whose stamp is greater than a row's stamp
made its first read after the row's last write landed. A row leaves when
``row_landed_r`` is set and no end in the find stage with ``end_walked_r`` set
has a stamp that is less than or equal to the row's. Stamps are compared
modulo 2^STAMP_W, and every live stamp is within 2^(STAMP_W-1) of the counter.

A found root that misses a union is therefore in the table when its request
is looked up. Only a union writes a root's word, and it writes the words of
both its keys. A walk that returns root R with old data read R before the
last write to R landed, and its first read came earlier still, so the row of
that write stays until the request leaves the find stage. A row whose write
was replaced leaves no gap, because the newer row holds the same key.

A row is held only while its request's writes wait or while an end that was
in flight before they landed is in the find stage. The older buffer row
drains within four cycles, so a row whose writes wait has at most two
younger rows. A walk starts while its request is in the find stage, with at
most ``FIND_SLOTS`` + 1 requests ahead of it unresolved and at most three
resolved requests with writes waiting, and an end that shares a walk is at
most ``FIND_SLOTS`` - 1 requests behind its owner. At most 2 × ``FIND_SLOTS``
+ 3 rows are therefore held, and ``TOUCHED_ROWS`` = 2 × ``FIND_SLOTS`` + 4
leaves one row for the record being applied. The assertion
``a_touched_no_overflow`` checks that every record finds a free row.

In the correct stage, each found root is compared with every valid key. On a
hit it takes the row's current root and data, and then the record not yet
applied (when ``record_valid_r`` is set) moves it as it moves the rows. A
root that misses the table keeps the data that its walk read. The result is
registered in ``correct_root_r``.

Writes
^^^^^^

The write buffer has two rows of 2 × LANES writes, an older and a newer. A
fire writes the request's entries into the newer row, which must be empty, so
the resolve's writes always have one destination. The newer row is fresh in
the next cycle and is not granted. In that cycle a waiting write of the older
row to a word that the newer row writes is replaced, so only the newer write
reaches the bank. Once the older row has emptied, the newer row moves into its
place. Within one
request each word is written once, the last lane that touches a root wins.
The assertion ``a_one_write_per_word`` checks that no two writes that can be
granted name one word, and ``a_no_word_both_ports`` that no bank writes one
word on both ports in one cycle.

Each bank's two ports go to the first two requests in this order: buffered
writes (the older row first), then the find reads in slot order (the oldest
request's ends first), then compression writes. The write buffer gives its
writes their ports a cycle ahead, from the writes that will still wait after
the current cycle, and registers each port's enable, word and data, so a bank
pin sees a register through the port mux. A row that a fire has just written
cannot be granted in its first cycle, so no fire enters that choice. The reads
are ranked on each bank and offset by the registered count of writes there.
The compressions are ranked among themselves when they are registered, and are
offset by the writes and the reads. A compression dropped after its rank was
taken leaves a gap, which only costs the later one its port for that cycle.
Each bank picks the word and data of its compression of rank 0 and of rank 1
from the registered compressions, and the offset alone chooses the port that
each of them takes. A compression's address and data therefore reach the pins
without passing through its grant. A compression that is not granted leaves
its word and data on a port that is not enabled, and a compression during a
flush is dropped at the enable, the last gate before the pins.

A read of a word that has a buffered write in either row waits for the write,
because a read and a write of one word in one cycle return unknown data. A
compression of such a word is dropped when it is registered, as is one whose
word an earlier compression of that cycle writes. Every write that waits in
the next cycle waited in this one, or was fired in this one and cannot be
granted in the next. A compression also waits for a walk that is reading or
checking an entry of its word. The walk's state stands in for its read
request, which is known only late in the cycle. The clear pass, the defect writes and the scrubber take every port, and
they run only while no request is in flight, queries included. A scrub step
holds the ports for two more cycles, its read and its rewrite, so
``o_req_ready`` stays low until they end. A query taken in those cycles would
otherwise read the scrubber's word in place of its own.

The maintenance accesses are ORed onto the bank pins rather than selected,
because nothing else takes a port while they run. The find stage, the query
requests and the query cache see only the maintenance that began in an
earlier cycle (``maintenance_held``). The scrub request of the current cycle
comes from the decoder's ports ``i_load_valid`` and ``i_open`` late in the
cycle, and it reaches only the maintenance accesses and ``o_req_ready``.
A flush empties the query groups and leaves their finds as they are. A query
find counts only while its group is valid, so the flush from the decoder's
ports does not reach the find states.

Unions change only roots, so a compression, which sets a node two or more
steps from its found root to that root, never targets a root and always
writes an ancestor, even when that root has since lost a union.

The finds, the compression writes and the resolve's root writes use a copy of
``i_epoch`` that amb_root registers, which keeps the input port off the paths
into the banks. The copy lags the port by one cycle, so the tag must change
only while no request is in flight. amb_decoder changes it on the clock edge
that ends the flush of a new window, which empties every stage and the table.
The clear pass, the defect writes and the scrubber use ``i_epoch`` directly.

Queries and joined classes
^^^^^^^^^^^^^^^^^^^^^^^^^^

Groups that only ask for activity bypass the find stage. amb_root_query takes
them only while no union is in flight (every stage and the write buffer
empty), because activity is fixed between unions, and every union or load
write empties its cache. A query whose root is found in the cycle that checks
the read entry goes to the result register in that cycle, so a query of a root
takes four cycles from the request to the result.

With every union that joins two clusters, the resolve also reports the
classes of the two clusters as they were before it (``o_res_joined``). The
flag ``active`` is set when one of them was active, and ``inactive`` when one
of them was inactive and is neither B nor a lone node without a defect. Both
are formed from the corrected roots that the lane's union met, after the
unions of the lanes before it, so they are exactly those of the union applied
in lane order. The growth engine uses them to keep the activity of the
candidates that no union can have changed (`Activity kept across passes`_).

Internal names
^^^^^^^^^^^^^^

A harness that reaches inside amb_root can use these registers and signals:
the resolve hand-off (``resolve_valid_r``, ``resolve_half_r``,
``resolve_first``, ``resolve_fire``, ``resolve_lane_r``, ``resolve_query_r``,
``resolve_root_r`` and ``resolve_root_addr``, ``_size``, ``_parity``,
``_capped``), the bank arrays (``u_banks.g_bank[b].u_ram``),
``correct_load`` (the oldest request leaves the find stage),
``correct_handoff`` (the correct stage moves to the resolve), ``correct_skip``
(the oldest request goes straight to the resolve), ``resolve_load`` (either of
the two), and the write buffer ``u_writes.write_r``.

.. list-table::
   :header-rows: 1

   * - Name
     - Contents
   * - ``u_find.enter_valid_r``, ``enter_lane_r``, ``enter_query_r``,
       ``enter_u_r``, ``enter_v_r``, ``enter_slot_r``
     - the request in the entry stage
   * - ``u_find.find_valid_r[q]``, ``find_lane_r[q]``, ``find_query_r[q]``,
       ``find_node_r[q]``, ``find_other_r[q]``, ``find_slot_r[q]``
     - the request in find slot q (slot 0 oldest)
   * - ``u_find.end_state_r[q*2*LANES+e]``
     - end e of slot q (2 × lane + side), ``END_DONE`` once its root is
       known
   * - ``u_find.end_start_r``, ``end_root_r``
     - the end's node, and its found root when done (address, size, parity,
       capped)
   * - ``u_find.end_stamp_r``, ``end_walked_r``
     - the landing counter at the walk's first read, and whether the walk
       has read
   * - ``u_find.end_leader_r``, ``end_own_r``
     - for an end that follows a walk of its own request, that end's index
       within the request, and whether the end walked itself
   * - ``u_find.end_stale_r``
     - the entry read by the end had a stale window tag
   * - ``u_touched.hit_r``, ``lookup_ready_r``
     - the keys that the oldest request's found roots hit, and whether they
       were compared in the cycle before
   * - ``correct_valid_r``, ``correct_lane_r``, ``correct_query_r``,
       ``correct_root_r``
     - the correct stage and its looked-up roots
   * - ``record_valid_r``, ``u_resolve.link_last_r``,
       ``u_resolve.closed_last_r``
     - the union record of the last fired request and whether it is not yet
       applied to the table
   * - ``u_touched.row_*``, ``u_touched.stamp_r``
     - the table of touched roots (fields above)
   * - ``u_writes.write_r[row][w]``, ``write_fresh_r``, ``write_trow_r``
     - the write buffer rows (row 0 older, row 1 newer), whether the newer row
       is fresh, and the table row of each buffer row
   * - ``u_writes.grant_r``, ``port_en_r``, ``port_word_r``, ``port_data_r``
     - the buffered writes granted in this cycle, and the bank ports that
       they take

Assertions
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Rule
   * - ``a_touched_no_overflow``
     - amb_root_touched
     - every fire finds a free row for its record
   * - ``a_record_row_free``
     - amb_root_touched
     - a record is never written over a row in use
   * - ``a_stamp_window``
     - amb_root_touched
     - every live row stamp is within half the stamp range of the counter
   * - ``a_lookup_agree``
     - amb_root_touched
     - all rows that hold a looked-up key give the same current root
   * - ``a_one_write_per_word``
     - amb_root_writes
     - no two buffered writes that can be granted name one word
   * - ``a_fire_into_free``, ``a_fresh_granted_never``
     - amb_root_writes
     - a fire finds the newer buffer row empty, and a fresh row is not granted
   * - ``a_no_word_both_ports``
     - amb_root_banks
     - no bank writes one word on both ports in one cycle
   * - ``a_no_read_during_write``
     - amb_root_banks
     - outside maintenance, no bank reads and writes one word in one cycle
   * - ``a_maintenance_alone``, ``a_maintenance_quiet``
     - amb_root_banks
     - no request, query or buffered write meets a maintenance access, and
       the maintenance accesses are all zero outside maintenance
   * - ``a_compress_pins``, ``a_compress_apart``
     - amb_root_banks
     - a granted compression finds its own word and data on its port, and no
       compression meets a query read
   * - ``a_resolve_in_order``
     - amb_root
     - requests fire in the order in which they were taken
   * - ``a_share_in_find``
     - amb_root_find
     - an end that follows a walk names an earlier used end of its own
       request, and an end copies only a finished end of a request in the
       find stage that walked itself
   * - ``a_walk_in_slot``, ``a_slots_packed``
     - amb_root_find
     - an unfinished end belongs to a valid slot, and the valid slots start
       at slot 0 without a gap
   * - ``a_take_room``, ``a_leave_done``
     - amb_root_find
     - a request is taken only into a free slot and leaves only with every
       root found

Figures
^^^^^^^

The find stage must hold enough requests to cover a walk's latency, which is
four cycles from the take to the lookup for an end that is its own root, and
two more for each step to the root. ``FIND_SLOTS`` = 4 is the smallest count at which a stream of requests
that the growth engine reports back to back reaches the resolve's ceiling of
one request every two cycles. The unit testbench (``root_lanes4``) takes
12,913, 10,405, 9,843, 9,680 and 9,658 cycles for its 3,648 groups with 2, 3,
4, 6 and 8 slots, and the decoder's growth scans give these rates.

.. list-table:: Growth rate by find slots (``make test TESTS='decoder_budget_1pct,decoder_budget_10pct'``)
   :header-rows: 1

   * - Find slots
     - Nodes a cycle at 1%
     - Cycles a pass at 1%
     - Nodes a cycle at 10%
     - Cycles a pass at 10%
   * - 2
     - 0.345
     - 74.0
     - 0.389
     - 277.0
   * - 3
     - 0.397
     - 70.1
     - 0.421
     - 265.5
   * - 4
     - 0.432
     - 68.9
     - 0.433
     - 264.0

The sweep was run without the registers of `Timing and proofs`_. Those cost
about 3 cycles a pass in the drain at its end, because the entry stage and
the key compare each add a cycle to the latency of a union request, and a
pass settles a cycle later. A request that goes straight from the lookup to
an idle resolve (``correct_skip``) wins back one of those cycles. The table
gives the rates of the root table as built.

.. list-table:: Root table rates (``make test TESTS='root_stream_1pct,root_stream_10pct,decoder_budget_10pct,decoder_budget_calibrated_1pct'``)
   :header-rows: 1

   * - Figure
     - Value
   * - Union requests a cycle, 10% stream
     - 0.365
   * - Union requests a cycle, 1% stream
     - 0.274
   * - Union stalls at 10%, cycles a pass (second pass)
     - 77.3 (264.8)
   * - Cycles a pass at 10%, mean decode a window
     - 271.2, 1,674
   * - Union drain and cycles a pass, calibrated table at 1%
     - 7.7, 51.1

The growth scan is the largest class of a 10% pass, and the growth scans
reach about 0.44 nodes a cycle at 10%, short of the 0.6 that the
architecture asks for. The dense passes wait for the resolve, which takes at
most one request every two cycles.

Timing and proofs
^^^^^^^^^^^^^^^^^

The lookup compares registered roots with registered keys and ends in
``correct_root_r``, so the resolve corrects only for the previous request, and
its writes go into one buffer row. Its synthesis at the slow corner (the first
step of ``make pnr-amb_root``) gives about 229,000 cells, and an estimate
before repair of -1.1 to -2.0 ns of setup slack on the resolve's own paths.
Without registers of their own, five paths would be too long for the clock in
the unit's layout and in the decoder's. They run from the request port
``i_req_u`` into ``u_find.end_root_r``, where a new request's nodes are
compared with the ends in flight, from the write buffer's writes, the window
tag and the compression addresses into the bank ports, and from the find
stage's roots into the correct stage. Each is cut by a register, without a
change of any result or of the clock constraints:

.. list-table::
   :header-rows: 1

   * - Path
     - Register that cuts it
   * - request port to the share compare
     - the entry stage (``u_find.enter_*_r``)
   * - write buffer to the bank pins
     - the ports chosen a cycle ahead (``u_writes.port_en_r``,
       ``port_word_r``, ``port_data_r``, ``grant_r``)
   * - window tag and parent compares to the bank pins, through the end of
       a walk
     - the stale flag, the end of the walk and the next read address of
       each entry read (``u_find.end_stale_r``, ``end_last_r``,
       ``end_edge_r``, ``end_next_r``), and for
       the activity queries the entry itself, registered as a root of its own
       when it is stale (``u_query.find_parent_r``)
   * - compression address to the bank pins
     - the compressions' drop and rank, taken a cycle ahead
       (``u_find.compress_rank_r``)
   * - find stage roots to the correct stage
     - the key hits of the oldest request (``u_touched.hit_r``, with
       ``lookup_ready_r``)

Four paths of the decoder outside the root table are cut the same way. The
growth engine settles its unions in the cycle after the last union result, so
the query scan's first row and the classes joined come from registers and not
from the root table's result port. It also marks the window's rows at the
launch (``window_rows_r``), so the scans do not compare layer numbers with the
window's shape. The limit scan takes the busy flags of its rows from a register
(``limit_busy_r``), so the window's rows and the ancilla mask reach its
iterator through a flop. The graph store tells whether the layer in progress has at
most one group left (``pending_last_r``) from a tree of pair checks, so its
load port's ready does not wait for the group pick.

The entry stage adds a cycle to the latency of every union request, and the
key compare adds one to a request whose last walk ends while the correct
stage is free. A pass settles a cycle later when its last union result is
the one it waits for.

With these registers the unit laid out alone (``make pnr PNR_UNITS=amb_root
PNR_BLOCKS=``) meets the clock at both corners, and the routed netlist is
proved equal to the RTL. The layout guide in ``syn/`` gives the figures.

Four more root table paths are kept short in the RTL as the table shows. Two
start at the decoder's ports, which also carry the delay cells that the
router adds for hold, and the others end at a bank's pins. None of these
measures moves a result or a handshake by a cycle.

.. list-table::
   :header-rows: 1

   * - Path
     - How it is kept short
   * - ``i_load_valid`` to ``u_find.end_port_r``
     - The finds, the query requests and the query cache take only the
       maintenance begun in an earlier cycle, and the maintenance accesses
       are ORed onto the bank pins. The scrub request does not reach the
       find stage.
   * - ``i_run`` to ``u_query.find_state_r``
     - The flush does not reset the query finds, which are masked by their
       groups.
   * - ``u_find.compress_addr_r`` to a bank's ``B_DIN``
     - Each bank picks its compressions of rank 0 and 1 from registers, and
       the offset of the writes and reads selects their ports.
   * - ``u_query.find_stale_r`` to a bank's ``B_ADDR``
     - A stale entry is registered as a root of its own, so no stale flag
       selects the address.

A compression during a flush is dropped at the bank's enable rather than at
its request, which keeps the flush out of the port allocation. The synthesis
step of ``make pnr-amb_decoder`` gives these slacks before any repair. Between
two such runs the slacks of unchanged logic move by up to 0.5 ns.

.. list-table::
   :header-rows: 1

   * - Paths
     - Slack before repair
   * - worst from ``i_load_valid``
     - 0.96 ns, into the growth engine, and no path into the root table's
       finds
   * - worst from ``i_open``
     - 1.16 ns, into the growth engine
   * - worst from ``i_run`` into the root table
     - 2.56 ns, into the write buffer's reset, and no path into
       ``u_query.find_state_r``
   * - worst from ``u_find.compress_addr_r``
     - 5.72 ns, into a bank's ``B_ADDR``
   * - worst from a query find's entry into the bank pins
     - 0.17 ns, from ``u_query.find_parent_r``

The worst root table paths of that step run from the find stage's walk
states into the banks' write and memory enables (-1.06 ns before repair).
They are the root table's longest paths into the banks.

The resolve's first half chains the size compare and add of two lanes in one
cycle, which is the worst path with ideal clocks.
The unit is synthesized with its registers kept by name, so that the
equivalence check can pair them and prove the routed netlist.

The root table has four proof jobs in ``formal/root`` (``make formal``), each
with two lanes and 16 nodes. Two are unbounded, one is bounded, and the
touched-roots job is not closed. ``make formal`` prints each job's mode and
depth.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design
     - Scope
   * - Resolve (``resolve.sby``)
     - amb_root_resolve
     - unbounded (induction, depth 2), with a cover task to depth 6
   * - Handoff (``handoff.sby``)
     - amb_root, two find slots
     - unbounded (induction, depth 2)
   * - Touched roots (``flight.sby``)
     - amb_root, two find slots
     - induction at depth 2 in two tasks, not closed: only the order task's
       base case passes
   * - Whole table (``root.sby``)
     - amb_root, four find slots
     - bounded at depth 7

The resolve proof checks amb_root_resolve against a reference that applies the
requests of each group one at a time in lane order: union by size, a tie to
the lower root address, B always wins, and the capped rule. The reference keeps
only the roots of the group's ends, so it needs no table. Every lane result
(tree edge, root, activity, capped and odd, the classes joined), every table
write and the unions that the resolve keeps for the next group must match it,
from any roots that the find stage can hand over under the conditions below.
The cluster cap can change at any time. The lanes of the first half see the cap of the first cycle
and the others the cap of the fire cycle, as if the register write landed
between two unions. The cover task reaches a found root that the last group
changed, two lanes that merge into one root, B winning such a merge, and a
capped odd query.

.. list-table:: Conditions of the resolve proof
   :header-rows: 1

   * - Condition
     - Rule
     - Checked by
   * - Handoff
     - The first half and the fire alternate, and the lanes and found roots do
       not change between them.
     - the handoff proof, and assertions in amb_root_resolve in every
       simulation
   * - In table
     - Every root that a used end names is a node or B.
     - the whole-table harness in simulation
   * - Sizes count
     - A root other than B has a size from 1 to 16, and the distinct roots of
       one group hold no more than 16 nodes.
     - the whole-table harness in simulation
   * - Roots agree
     - Two ends with one root see one size, parity and capped flag.
     - the whole-table harness in simulation
   * - Roots left
     - No current root lost a union of the group resolved last, and a root
       that the last group ended at carries the fields that group left.
     - the whole-table harness in simulation
   * - Found
     - A found root is the current root, or a root that a union of the last
       group joined, when the current root is the one that union ended at.
     - the whole-table harness and the touched-roots harness in simulation

The handoff proof takes amb_root with free requests, maintenance, flushes and
table contents, and shows that the first half and the fire alternate and that
the request in the resolve does not change between them.

The touched-roots harness (``amb_root_flight_harness``) states why a walk can
miss any number of unions and the request still resolves as if the requests
were applied one at a time in lane order. It keeps a lane-order reference of
the clusters, which takes every request when the resolve fires it, and ghost
ranks that grow with each union as union by size allows (a parent always ranks
above its child). Its invariants below are meant to be inductive: a state that
satisfies them is followed by one that satisfies them too, and the state after
reset satisfies them from any table that the reference agrees with. The
harness names the registers in the list of internal names above. The
invariants fall into six groups, and each of the job's two tasks proves some
groups from all groups held in the cycle before, so the two tasks together
would prove every group.

.. list-table:: Invariants of the touched-roots proof
   :header-rows: 1

   * - Invariant
     - Rule
   * - Table
     - The banks with the buffered writes applied, the younger buffer row
       last, give every node a parent in its own cluster that ranks above it,
       and every root its size, parity and capped flag. A stale window tag
       reads as a lone root without a defect.
   * - Write buffer
     - A row holds one write per word, and the older row holds none of the
       words of the younger unless the younger is fresh. A write granted in
       the cycle before still waits in a row that is not fresh, a bank has
       two such writes at most, and they hold its ports in buffer order with
       their words and data.
   * - Walks
     - Every node that a walk has reached or read, or is reading, is in the
       cluster of its start node and ranks above the node before it. Only a
       live end has a walk of its own, so a later request never copies the
       root of an unused end. An entry being checked has a stale flag that
       matches its window tag, an end-of-walk flag, a flag for a parent
       equal to B and a next read address that match its entry, an end
       waiting for a port has its own node as its next read address, and the request in the entry register is a
       union request on nodes. A compression writes a non-root's parent with
       a node of its cluster that ranks above it, no two compressions write
       one word, and each one's rank counts the compressions ahead of it on
       its bank.
   * - Found roots
     - The root of every finished end in the find stage, and every root that
       a walk reads, is the current root with its current data, or a key of
       the record not yet applied, or a key of a row that is not landed or
       whose stamp is not older than the end's walk stamp. That row gives the
       end's current root. While ``lookup_ready_r`` is set, the oldest
       request's ends are done and each key hit names exactly the rows whose
       keys hold that end's found root.
   * - Correct and resolve
     - The roots in ``correct_root_r`` are current while the resolve holds the
       request before, and the roots in the resolve meet the Found condition
       of the resolve proof.
   * - Rows and record
     - Every key of a row belongs to the cluster that the row gives, with its
       current data once the record not yet applied has moved it. The record
       equals the unions of the last request that the reference took, and its
       row is free.
   * - Stamps
     - For an end in slot q, the landings since its walk stamp, plus the
       writes waiting, plus four for each request ahead of it, stay within
       20 for an end that walked and 24 for a copy, which is
       less than half the stamp range. Every busy buffer row names a row that is
       not landed.
   * - Lane order
     - Every result equals the reference's, and the first half of the resolve
       holds the unions and results of its lanes.

The harness assumes these conditions:

.. list-table:: Conditions of the touched-roots harness
   :header-rows: 1

   * - Condition
     - Checked by
   * - Every fire finds a free row of touched roots.
     - ``a_touched_no_overflow`` in every simulation, and ``p_touched_room``
       in ``root_harness_flight``
   * - Requests are union requests (at least one lane that is not a query),
       and the window tag, the cap, flush and maintenance are held.
     - activity-only groups in the whole-table proof and in
       ``root_harness_flight``, which sends them

Neither task is proved. Each task runs with a limit of 240 seconds, within
which the order task's base case passes and its induction step is left
undecided, while the table task's induction step fails, so its invariants are
not inductive, and its base case is left undecided. Given 17 minutes of solver time, the
table task's base case still did not finish. The job is listed as an open
proof, so ``make formal`` reports it as not proved, and fails only on a
counterexample or an error. Closing it needs more of the invariants that an
induction step needs (or a cheaper form of them), and is open. A progress
bound is not among the invariants either, because a walk's length and the port
grants are not. The same properties are concurrent assertions in
``root_harness_flight`` (``make test TESTS=root_harness_flight``), which runs
the harness beside the whole-table harness from 1,000 tables built by union by
size, with activity-only groups, and checks the free-row condition. There, 3,783
requests leave the find stage with a root that missed a union and is corrected
from the table, and every invariant and result holds. A copy of the design whose
rows leave as soon as their writes land (the fault of the design review's
first finding) fails that test.

The whole-table proof checks amb_root against a reference that applies every
group in lane order. It starts from any table that union by size can leave: a
forest no more than five steps deep whose root sizes count their nodes, with
free defects, capped flags and stale window tags. After one reset cycle the
reference takes the table as it stands, so the proof covers every request
sequence of its length from any such table, not only from a cleared one.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Lane order
     - every result presented matches the reference (lanes, roots, tree edges,
       activity, capped clusters, the classes that each union joined)
   * - No extra result
     - no result is presented without an accepted group behind it
   * - Bounded flight
     - at most three groups more than the query groups in flight are accepted
       and not yet answered
   * - Progress
     - a result follows within 24 cycles while ``i_res_ready`` is held

The whole-table proof is bounded at depth 7, because the solver did not finish
the next step within 5 minutes. The proof tool registers the harness checks, so
a check sees the cycle before, and the depth covers the reset cycle and 5 cycles
of requests. That reaches the first results of activity-only groups and union
requests through the find stage, but no union result, no second request
behind it and not the 24-cycle progress bound. Union results are proved by the
touched-roots proof instead. The find stage's conditions of the resolve proof
are checked only where a request reaches the resolve, so ``root.sby`` runs
without them (``FIND_CHECK=0``), and they are checked in simulation
(``make test TESTS=root_harness_random``). The same properties are concurrent
assertions in that testbench, which builds 1,000 tables by union by size and
checks about 86,000 result groups from them with four find slots.

Frame tracker
-------------

amb_frame takes the corrections of the committed pass of both decoders as the
window manager's rings accept them (the decoder's correction handshake, with
``o_corr_first`` clear). For each type it keeps the observable changes of the
window in decode by layer, where a SPACE correction at layer l on the type's
logical support flips every layer from l on. A window that is abandoned
leaves nothing, because ``i_run`` low or ``i_start`` clears them.

At ``o_window_commit`` the tracker takes the window at once. The committed
round moves to ``o_commit_round``, the observables at the window's end are
formed in the same cycle, and the window's first round, starting observables
and changes are kept until the next commit. A request for a round of that
window is answered from them, and an older round from a 256-entry history of
O_Z and O_X, which a writer fills with the window's rounds one a cycle after
the commit. The writer takes at most 2d cycles and the next commit comes only
after the next window's 2d layers have been loaded, so the writer is always
idle at a commit (``a_commit_quiet``). The FINAL record comes with the final
window's commit, and FINAL_OUTCOME is formed from the observables at its end.
A response therefore waits neither for the window's trace nor for the history
writes. The feed-forward FIFO holds 16 requests, and the head is answered as
soon as its status is decided.

.. list-table:: amb_frame
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_run``, ``i_start``, ``i_enable``, ``i_patch_lost``
     - in
     - 1
     - instance state
   * - ``i_distance``
     - in
     - DIST_W
     - register
   * - ``i_corr_x_valid``, ``i_corr_x``, ``i_corr_z_valid``, ``i_corr_z``
     - in
     - correction_t
     - corrections of the committed pass, as the rings accept them
   * - ``i_commit``, ``i_commit_round``
     - in
     - 1, ROUND_W
     - ``o_window_commit`` and ``o_commit_round`` of amb_window
   * - ``i_final_valid``, ``i_final_round``, ``i_final_basis``,
       ``i_final_raw``
     - in
     - 
     - FINAL record, with the final window's commit
   * - feed-forward request and response
     - 
     - 
     - instance ports
   * - ``o_final_valid``, ``o_final_basis``, ``o_final_outcome``,
       ``o_final_raw``
     - out
     - 1
     - FINAL_OUTCOME register, valid until ``i_start``
   * - ``o_count_request``
     - out
     - 1
     - counter pulse

Backlog monitor
---------------

.. list-table:: amb_monitor
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_enable``, ``i_initializing``, ``i_start``
     - in
     - 1
     - instance state
   * - ``i_first_round``
     - in
     - 1
     - round 0 entered the queue (releases NO_LINK)
   * - ``i_depth``
     - in
     - DEPTH_W
     - queue depth
   * - ``i_window_launch``, ``i_window_commit``
     - in
     - 1
     - window events
   * - ``i_lost_event``
     - in
     - LOST_CAUSES
     - patch-lost event pulses by cause
   * - threshold and spacing registers, ``i_distance``, ``i_round_period``
     - in
     - 
     - registers
   * - ``i_tinj_req``, ``o_tinj_grant``
     - 
     - 1
     - instance ports
   * - ``o_throttle_level``, ``o_stall``, ``o_stall_reason``,
       ``o_patch_lost``
     - out
     - 
     - instance ports, registered
   * - ``o_lost_cause``
     - out
     - LOST_CAUSES
     - sticky causes
   * - ``o_avg_decode``, ``o_max_decode``
     - out
     - CYCLE_W
     - DECODE_TIME fields, registered
   * - ``o_peak_depth``
     - out
     - DEPTH_W
     - peak depth since start, including this cycle's depth

A window runs from ``i_window_launch`` to ``i_window_commit``, and its elapsed
time is zero outside that span. The peak depth register takes the larger of
the depth and itself every cycle, and the depth at start. ``o_peak_depth``
drives the value that the register takes in that cycle, because QUEUE_DEPTH
returns the live depth beside it and must never show a lower peak.

Storage
-------

Every RAM is an amb_ram_1p or amb_ram_2p. Arrays of more than 4,096 bits are
built from the kit's SRAM macros, and smaller ones from flops. Each decoder
splits its per-node RAMs into four banks by the low two bits of the ancilla
index, so that four lanes can reach four nodes in one cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Contents
     - Words x bits
   * - Syndrome queue
     - amb_synq
     - queue records
     - 256 x 606
   * - Hot history
     - amb_detect, each
     - detection events of the last 256 rounds
     - 256 x 60
   * - Node store
     - amb_graph, each
     - window tag, pass, marks, defect, flag codes, second boundary code,
       growth counts and fused flags per slot
     - 4 banks of 352 x 62
   * - Root table
     - amb_root, each
     - window tag, parent, size, parity, capped flag
     - 4 banks of 352 (B is always a root and is not stored)
   * - Forest
     - amb_peel, each
     - window tag, tree degree, XOR of tree slots, residual defect
     - 4 banks of 352 x 10
   * - Leaf queues
     - amb_peel_lane, four per decoder
     - leaves of one bank
     - 352 x 15
   * - Correction buffer
     - amb_window_ring, each type
     - corrections held until the window commits
     - 1,408 x 14

Each forest bank holds only 3,520 bits, but it is built from one 2P 512 x 16
macro (MACRO set), because a flop array with two write ports is several times
larger. The window tags, the carried defects, the frontier bitmaps, the
forest's leaf and peeled maps, the calibration tables with their expanded
rows and the Pauli frame are flops.

Registers and crossing
----------------------

amb_apb_bridge holds the address, direction, write data and strobes of an
access in ``i_pclk`` registers without reset, loaded only when an access
starts, which needs both the request and the synchronized acknowledge low
and the core ready. It raises a level request. amb_regs synchronizes the
request, performs the access once on its rising edge, and raises a level
acknowledge with the read data and error, which it holds until the request
falls. The core ready indication is a core register that is low in core reset
and high one cycle after it, synchronized to ``i_pclk``. After a core reset,
amb_regs ignores the request until it has seen it low. The bridge ends an
access with PSLVERR at once while it sees the core not ready.

amb_regs decodes every access and refuses what the register map forbids. The
timing, limit and threshold registers sit in amb_regs_thresholds, which
returns the addressed read value and takes the write with its bytes already
merged.

A read takes every field in the cycle of the access. QUEUE_DEPTH returns the
depth of amb_synq beside ``o_peak_depth`` of amb_monitor, which already
includes that depth. The fields of DECODE_TIME, COMMIT_ROUND, FINAL_OUTCOME
and TABLE_STATUS each come from registers that change on the same edge, and so
do PATCH_LOST, STALL and STALL_REASON in STATUS. The stall and its reason
follow ENABLED and INITIALIZING one cycle later, which no read can see.
ENABLED changes only with a CTRL write, and the next access is performed
several cycles after it. INITIALIZING changes only while the instance is
disabled, and the reason is DISABLED in both cycles.

amb_regs also holds the shadow table (``o_shadow``) and PENDING
(``o_table_pending``), and pulses ``o_config_write`` in the cycle a CONFIG
write is performed. A CTRL write with APPLY set sets PENDING, and
``i_table_copy`` (amb_calib's ``o_copy``) clears it on the edge that ends the
copy cycle. In a cycle with both, the copy wins and the APPLY is lost, which
the register map allows because PENDING was already set. A table write is
refused while PENDING is set in the cycle of the access, also in the copy
cycle. TABLE_STATUS.GENERATION reads ``i_table_generation``. A core reset
returns every shadow weight to 2 and each W_c to 1 (``CAL_TABLE_RESET`` in
amb_pkg), and clears PENDING. TABLE_CORR is decoded as the word after the last
TABLE_TIME word in amb_regs_table.

For correlated decoding amb_regs drives CONFIG.CORRELATE on ``o_correlate``,
which is stable while enabled, and counts MARK_OVERFLOWS from
``i_count_mark_overflows``. That input has one bit per stabilizer type, which
amb_window pulses in the commit cycle of a window for each type whose mark
list overflowed. Both bits in one cycle add two, and the count saturates like
the other counters. The other counters keep their single-event inputs.
