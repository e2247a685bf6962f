Ambert-QEC interface specification
==================================

Ambert-QEC decodes one rotated surface-code patch of odd distance 3 to 11.
The readout controller sends one syndrome frame per round on an AXI4-Stream
port. The instance checks each frame, turns it into detection events and edge
weights for the X and Z decoding graphs, queues it, and decodes sliding
windows of 2d rounds with a weighted union-find decoder per stabilizer type.
With correlated decoding on, each window is decoded twice, and the second
decode of each type lowers the weights of the qubits that the first decode of
the other type corrected, so a Y error is not charged once per graph.
The edge weights come from a calibration table of per-qubit weights that
software writes, lowered by the flags of each round. The corrections of the
first d rounds of every window are committed to a Pauli frame, which answers
the sequencer's feed-forward requests. A backlog monitor paces T-injection
grants and stalls the sequencer when the decoder falls behind. Software
configures and observes the instance over APB4.

This document gives everything that is seen at the ports and registers. A
testbench written from it alone can check the instance bit for bit.

Operation
---------

After a core reset, wait until STATUS.INITIALIZING is clear. Write CONFIG with
the distance, the basis of the initial state and CORRELATE if you want
correlated decoding, write the calibration table if you use one, adjust any
threshold you need, and set CTRL.ENABLE, with CTRL.APPLY in the same write if
you wrote the table. The instance then stalls with reason NO_LINK until
round 0 arrives, decodes every window as its rounds come in, and answers
feed-forward requests as their rounds commit. When the window that holds the FINAL
frame commits, STATUS.DONE is set and FINAL_OUTCOME holds the corrected
outcome. Clear CTRL.ENABLE before you start the next experiment. Thresholds
can be changed at any time, and CONFIG only while the instance is disabled. A
new calibration table can be applied at any time and takes effect at a window
boundary.

Clocks and resets
-----------------

The instance has two clock domains. The core domain runs every unit on
``i_clk`` (80 MHz) with ``i_rst_n``. The APB front end runs on ``i_pclk`` with
``i_presetn``, at up to 25 MHz (a period of at least 40 ns), so ``i_pclk`` is
the slower clock. The clocks are asynchronous to each other. Both resets are
active low and synchronous to their own clock, and each must be held low for
at least four ``i_pclk`` cycles. The readout, sequencer, trace and
feed-forward ports all belong to the core domain.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Core clock
   * - ``i_rst_n``
     - in
     - 1
     - Core reset, synchronous, active low
   * - ``i_pclk``
     - in
     - 1
     - APB clock
   * - ``i_presetn``
     - in
     - 1
     - APB reset, synchronous to ``i_pclk``, active low
   * - ``i_psel``
     - in
     - 1
     - APB select
   * - ``i_penable``
     - in
     - 1
     - APB enable
   * - ``i_pwrite``
     - in
     - 1
     - APB write
   * - ``i_paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error
   * - ``i_s_tvalid``
     - in
     - 1
     - Syndrome stream valid
   * - ``o_s_tready``
     - out
     - 1
     - Syndrome stream ready
   * - ``i_s_tdata``
     - in
     - 32
     - Syndrome stream data
   * - ``i_s_tlast``
     - in
     - 1
     - Last word of a frame
   * - ``i_tinj_req``
     - in
     - 1
     - T-injection request, held until granted
   * - ``o_tinj_grant``
     - out
     - 1
     - T-injection grant, one-cycle pulse
   * - ``o_throttle_level``
     - out
     - 3
     - Throttle level 0 to 4
   * - ``o_stall``
     - out
     - 1
     - Sequencer stall
   * - ``o_stall_reason``
     - out
     - 3
     - Highest-priority stall cause (table `Stall`_)
   * - ``o_patch_lost``
     - out
     - 1
     - Patch lost, sticky
   * - ``i_ff_req_valid``
     - in
     - 1
     - Feed-forward request valid
   * - ``o_ff_req_ready``
     - out
     - 1
     - Feed-forward request ready
   * - ``i_ff_req_round``
     - in
     - 32
     - Round of the logical measurement
   * - ``i_ff_req_basis``
     - in
     - 1
     - Measured basis (0 Z, 1 X)
   * - ``i_ff_req_raw``
     - in
     - 1
     - Raw logical outcome
   * - ``i_ff_req_tag``
     - in
     - 8
     - Request tag, returned in the response
   * - ``o_ff_rsp_valid``
     - out
     - 1
     - Feed-forward response valid
   * - ``i_ff_rsp_ready``
     - in
     - 1
     - Feed-forward response ready
   * - ``o_ff_rsp_tag``
     - out
     - 8
     - Tag of the request answered
   * - ``o_ff_rsp_outcome``
     - out
     - 1
     - Corrected logical outcome
   * - ``o_ff_rsp_status``
     - out
     - 2
     - Response status (table `Feed-forward`_)
   * - ``o_trace_x_valid``
     - out
     - 1
     - X trace entry valid
   * - ``o_trace_x_kind``
     - out
     - 2
     - X trace entry kind
   * - ``o_trace_x_round``
     - out
     - 32
     - X trace entry round
   * - ``o_trace_x_index``
     - out
     - 7
     - X trace entry qubit, ancilla or count
   * - ``o_trace_x_gen``
     - out
     - 4
     - X trace entry table generation
   * - ``o_trace_x_marks``
     - out
     - 2
     - X trace entry mark bits
   * - ``o_trace_z_valid``
     - out
     - 1
     - Z trace entry valid
   * - ``o_trace_z_kind``
     - out
     - 2
     - Z trace entry kind
   * - ``o_trace_z_round``
     - out
     - 32
     - Z trace entry round
   * - ``o_trace_z_index``
     - out
     - 7
     - Z trace entry qubit, ancilla or count
   * - ``o_trace_z_gen``
     - out
     - 4
     - Z trace entry table generation
   * - ``o_trace_z_marks``
     - out
     - 2
     - Z trace entry mark bits
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, in the ``i_pclk`` domain

Port timing
~~~~~~~~~~~

Every input is sampled by a register of its own clock domain, and every
output is driven from one. The instance is timed with these budgets at the
ports of each domain.

.. list-table::
   :header-rows: 1

   * - Budget
     - Value
   * - Maximum input delay
     - 40% of the clock period
   * - Minimum input delay
     - 0.5 ns
   * - Maximum output delay
     - 40% of the clock period
   * - Minimum output delay
     - -0.3 ns (0.3 ns hold at the receiving register)

The resets are timed as data inputs of their own domain after the clock tree
is built.

Code geometry
-------------

Data qubits sit on a d x d grid. Qubit (r, c) with row r and column c, both
0 to d-1, has data index q = r*d + c.

Stabilizers sit on the corners of the grid. Plaquette (i, j), with i and j
from 0 to d, touches the data qubits (i-1, j-1), (i-1, j), (i, j-1) and (i, j)
that exist. The plaquettes that carry a stabilizer are:

* bulk plaquettes (1 <= i, j <= d-1): X type when i + j is even, Z type when
  it is odd;
* top and bottom plaquettes (i = 0 or i = d, 1 <= j <= d-1) with i + j even:
  X type, weight two;
* left and right plaquettes (j = 0 or j = d, 1 <= i <= d-1) with i + j odd:
  Z type, weight two.

Each type has (d*d - 1)/2 stabilizers. The ancilla index a of a stabilizer
counts the plaquettes of its type in raster order (i, then j, ascending) from
0. Qubit index of an ancilla is d*d + a for X ancillas and
d*d + (d*d - 1)/2 + a for Z ancillas, so the 2d*d - 1 qubits are numbered
data first, then X ancillas, then Z ancillas.

X stabilizers detect Z errors, and Z stabilizers detect X errors. The X
decoding graph therefore produces Z corrections and the Z graph produces X
corrections. The logical operators are:

* Z_L: Z on row 0 (data qubits 0 to d-1);
* X_L: X on column 0 (data qubits 0, d, 2d, ..., (d-1)*d).

A Z-basis outcome is flipped by X errors on row 0, so it is corrected by the
parity of X corrections (Z graph) on row 0. An X-basis outcome is corrected by
the parity of Z corrections (X graph) on column 0.

Frame format
------------

A frame is a sequence of 32-bit words on the syndrome stream. Every field
starts on a word boundary and is packed least significant bit first: bit k of
a field is bit k mod 32 of the field's word k/32. Unused bits of a field's
last word must be zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Bits
   * - 0
     - Header
     - 1
   * - 1
     - Round number
     - 32
   * - 2
     - Syndrome (ROUND) or data measurement (FINAL)
     - d*d - 1 or d*d, ceil(d*d/32) words
   * - then
     - Leakage flags of all qubits
     - 2d*d - 1, ceil((2d*d-1)/32) words
   * - then
     - Erasure flags of all qubits
     - 2d*d - 1, ceil((2d*d-1)/32) words
   * - last
     - CRC-32
     - 32

The header holds the frame type in bits 3:0 (1 ROUND, 2 FINAL), the distance
in bits 11:8, the basis of a FINAL frame in bit 12 (0 Z, 1 X, zero in a ROUND
frame) and the value 0xA5 in bits 31:24. Every other header bit is zero. The
syndrome field holds the X ancillas' measurements at bits 0 to n-1 and the Z
ancillas' at bits n to 2n-1, with n = (d*d-1)/2. The data measurement of a
FINAL frame holds data qubit q at bit q. The flag fields follow the qubit
numbering of `Code geometry`_. The CRC word is the CRC-32 that zlib's
``crc32`` computes over every preceding word of the frame, each word taken as
four bytes in little-endian order.

.. list-table:: Frame length
   :header-rows: 1

   * - d
     - 3
     - 5
     - 7
     - 9
     - 11
   * - Syndrome words
     - 1
     - 1
     - 2
     - 3
     - 4
   * - Flag words, each field
     - 1
     - 2
     - 4
     - 6
     - 8
   * - Frame words
     - 6
     - 8
     - 13
     - 18
     - 23

``i_s_tlast`` must be high on the CRC word and low on every other word.

The leakage and erasure flags of a FINAL frame are covered by the CRC but
otherwise ignored.

Ingest
------

Experiment
~~~~~~~~~~

An experiment starts when software sets CTRL.ENABLE after the initialization
pass has ended (`Reset`_). Its rounds are numbered from 0. It ends when the
window holding its FINAL record commits, or when the patch is lost, or when
software clears CTRL.ENABLE.

The ingest keeps an expected round E, which is 0 at enable. A frame is judged
when its last word arrives. It is dropped when its CRC is wrong, its length
is not the one that the Frame length table gives for CONFIG.DISTANCE
(``i_s_tlast`` early, or missing on the CRC word, in which case every word up
to and including the next ``i_s_tlast`` belongs to the bad frame), or its
header is bad (wrong magic, unknown type, distance other than
CONFIG.DISTANCE, a nonzero reserved bit, bit 12 set in a ROUND frame). A
frame that fails several checks is counted once, as a length error before a
CRC error before a header error. Nonzero unused bits in a field's last word
are ignored. A frame dropped for its CRC, length or header is counted, raises
IRQ_STATUS.FRAME_ERROR and has no other effect. Its round becomes lost, and is
filled later by the gap or timeout rules.

A good frame with round n is handled as follows.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter
   * - n = E
     - accepted as a NORMAL or FINAL record, E = E + 1
     - FRAMES_OK
   * - E < n <= E + LINK_LIMIT
     - rounds E to n-1 inserted as erased records, then n accepted
     - GAP_ROUNDS (n - E), FRAMES_OK
   * - n > E + LINK_LIMIT
     - link lost, patch lost
     - none
   * - n < E, round n was filled as erased, FINAL frame
     - taken as the FINAL record of round E
     - LATE_FRAMES, FRAMES_OK
   * - n < E, round n was filled as erased
     - dropped
     - LATE_FRAMES
   * - n < E, otherwise
     - dropped
     - DUPLICATES

A round counts as filled as erased when it is one of the last 256 rounds below
E and was inserted as erased. A frame for an older round counts as late.
After the FINAL record has been accepted, every further frame is dropped and
counted in LATE_FRAMES, whether or not it passes its checks.

Round timer and link loss
~~~~~~~~~~~~~~~~~~~~~~~~~

The round timer runs from the acceptance of round 0 until the FINAL record is
accepted. It counts cycles since the last accepted or inserted record, and a
gap fill restarts it at the frame that caused the fill. When it
reaches ROUND_TIMEOUT, one erased record is inserted for round E, E is
incremented, TIMEOUT_ROUNDS is counted and the timer restarts. When a frame
for round E completes in the same cycle, the timeout wins and the frame is
late.

More than LINK_LIMIT consecutive erased records (inserted by gaps or
timeouts) is a link loss and raises patch lost (cause LINK). A NORMAL record
resets the run. When the run passes LINK_LIMIT partway through a gap fill,
the rest of the fill is dropped, and GAP_ROUNDS counts the rounds up to and
including the one that passed the limit. When the queue overflows partway
through a gap fill, the rest of the fill is dropped, GAP_ROUNDS counts the
rounds inserted until the loss takes effect (at most n - E), and the frame
counts in FRAMES_OK only when its own record was inserted before then.

From enable until round 0 is in the queue, the stall reason is NO_LINK. When
no record has been accepted or inserted START_TIMEOUT cycles after enable,
patch lost is raised (cause START).

Erased rounds
~~~~~~~~~~~~~

An erased record repeats the previous round's syndrome (zero before round 0),
so its detection events are zero. Its flags are zero and every ancilla's
time-up weight is 0 in both types.

Flow control
~~~~~~~~~~~~

``o_s_tready`` is low in core reset, during the initialization pass, while
erased records of a gap or timeout are being inserted, and while detection
cannot take a record. While the instance is disabled, after the FINAL record,
and while the patch is lost, ``o_s_tready`` is high and every frame is
discarded. A frame is judged or discarded by the state in the cycle of its
last word. Frames discarded while disabled or lost are not counted.

``o_s_tready`` can stay high for one cycle after the last word of a good
frame, so the first word of the next frame can be taken while the frame waits
for detection. Every rule above counts a frame as complete in the cycle in
which its last word is transferred.

Detection
---------

Detection handles each record once for X and once for Z. For a type with
ancilla syndrome s(r), the detection event of ancilla a in round r is
e(r, a) = s(r, a) XOR s(r-1, a).

First round
  The type that the initial state fixes (CONFIG.INIT_BASIS: Z basis fixes
  Z stabilizers, X basis fixes X stabilizers) compares round 0 with zero. The
  other type has no detectors in round 0: its round-0 events are zero and its
  round-0 syndrome is only the reference for round 1.

Final round
  In the FINAL record of round F with basis b, the type measured by b (Z
  basis measures Z stabilizers) takes s(F, a) as the parity of the data bits
  in stabilizer a's support, so its events compare the data measurement with
  the last syndrome. The other type has no events in round F. A FINAL frame
  at round 0 follows the first-round rule. Detection also
  computes the raw logical parity: the XOR of the data bits on row 0 for Z
  basis, on column 0 for X basis.

Weights
  The leakage and erasure flags, the erased rounds and the hot ancillas of
  each round lower the weights of that round's edges from the calibration
  table, as `Edge weights`_ gives.

Hot stabilizers
  Per type and ancilla, the hot detector keeps the number of detection
  events (before the carried defects are applied) in the last 256 rounds of
  the experiment, round r included. The
  ancilla is hot in round r when that count exceeds HOT_THRESHOLD. Rounds
  before round 0 of the current experiment count as zero, so a new
  experiment starts with every count at zero. Erased records add zero. A
  FINAL record is neither counted nor weighted. IRQ_STATUS.HOT is raised in a
  round in which any ancilla becomes hot.

Syndrome queue
--------------

The queue holds up to 256 rounds. Its depth, in rounds, counts records
written and not yet released, and is read in QUEUE_DEPTH. A record that
arrives while 256 are held is dropped and raises patch lost (cause
OVERFLOW). A release in the same cycle as an arrival is applied first.

Decoding graph
--------------

Nodes
~~~~~

A window has up to 2d layers. Layer l of window k holds round kd + l. Node
(l, a) is ancilla a of one type in layer l, and has the 11-bit address
{l[4:0], a[5:0]}. The virtual boundary node B has address 0x580 (layer 22,
ancilla 0). Nodes of one type never connect to nodes of the other.

Edges
~~~~~

Every node has seven edge slots.

.. list-table::
   :header-rows: 1

   * - Slot
     - Name
     - Other end
     - Correction
   * - 0
     - NW
     - ancilla at plaquette (i-1, j-1), same layer
     - data qubit (i-1, j-1)
   * - 1
     - NE
     - ancilla at plaquette (i-1, j+1), same layer
     - data qubit (i-1, j)
   * - 2
     - SW
     - ancilla at plaquette (i+1, j-1), same layer
     - data qubit (i, j-1)
   * - 3
     - SE
     - ancilla at plaquette (i+1, j+1), same layer
     - data qubit (i, j)
   * - 4
     - BOUND
     - B
     - the ancilla's canonical boundary qubit
   * - 5
     - DOWN
     - same ancilla, layer l-1
     - measurement of the ancilla in round l-1
   * - 6
     - UP
     - same ancilla, layer l+1
     - measurement of the ancilla in round l

A space slot exists when the plaquette at its offset carries a stabilizer of
the same type. The data qubit named for a slot is then in both stabilizers.
A data qubit of a stabilizer that no other stabilizer of the same type
contains is a boundary qubit of that ancilla. The BOUND slot exists when the
ancilla has at least one boundary qubit, and its canonical boundary qubit is
the one with the lowest data index. Two boundary qubits of one ancilla differ
by a stabilizer of the other type, so either correction is equivalent.

The weight of a space slot in layer l is the space weight of its data qubit
for the graph's type in round kd + l. The weight of BOUND is the lower of the
space weights of the ancilla's boundary qubits, each after its own flags, and
BOUND still corrects the canonical boundary qubit. The weight of the
time-like edge between layers l and l+1 is the ancilla's time weight in round
kd + l. `Edge weights`_ defines the space and time weights.

Window boundaries
~~~~~~~~~~~~~~~~~

Bottom
  In window 0, the bottom layer of the type fixed by the initial state is
  closed: layer 0 holds detectors and has no DOWN slot. For the other type,
  layer 0 does not exist and the DOWN slot of layer 1 goes to B, with the
  time weight of round 0. In every later window, layer 0 has no DOWN slot and
  the carried defects of `Windows`_ are XORed into its events.

Top
  In a window that is not final, the UP slot of the top layer goes to B,
  with the time weight of the top round. In the final window, the type
  measured by the FINAL basis has the data-measurement layer as its top layer,
  which has no UP slot. For the other type the final window ends one layer
  earlier, and the UP slot of its top layer goes to B.

Every node of a window layer exists for ancillas 0 to (d*d-1)/2 - 1. Slots
that lead outside the layers of the window do not exist.

Windows
-------

Window k commits rounds kd to kd+d-1 and buffers rounds kd+d to kd+2d-1. It
launches when window k-1 has committed and the record of round kd+2d-1 is a
NORMAL or erased record in the queue. It is the final window instead when the
queue holds a FINAL record whose round F is at most kd+2d-1. The final window
covers rounds kd to F and commits all of them. A FINAL record never stands in
for round kd+2d-1, so a FINAL frame behind a backlog waits for the normal
windows ahead of it. A window's decode time runs from its launch to its
commit, so it includes the window's load. DECODE_TIME, the rate and elapsed
inputs of `Throttle`_, STALL_TIME and WINDOW_BUDGET all count this time.

A FINAL frame at round 0, 1 or 2 makes window 0 final with only F+1 rounds,
and a type can then have no layer with detectors (`Window boundaries`_). For
example, with F = 0 the type that the FINAL basis does not measure has no
layer at all, and the measured type has none either when the initial state
does not fix it. Such a type decodes an empty graph and commits no
correction. The window still commits, and its marker appears on both trace
ports.

A window's decode is the weighted union-find of `Decode order`_ on each type,
followed by peeling, or two of them with correlated decoding
(`Correlated decoding`_). It commits when both types have finished. Then:

* every correction in layers 0 to d-1 of a normal window, and in every layer
  of the final window, is committed; a time-like correction between layers l
  and l+1 belongs to layer l;
* the carried-defect vector of a type has bit a set when the window
  commits a time-like correction of ancilla a between layers d-1 and d. It
  is XORed into the events of layer 0 of the next window only, and it is
  rebuilt at every commit and cleared at enable;
* committed corrections go to the trace ports and the frame tracker;
* the queue releases rounds kd to kd+d-1 (all rounds of the final window).

A window whose decode time runs past WINDOW_BUDGET cycles raises patch lost
(cause BUDGET). A cluster that is capped and odd when growth ends raises
patch lost (cause CAPPED). Neither window commits.

Decode order
------------

The decode of one type is defined by one sequential order. Any implementation
must produce the same corrections.

Clusters are the sets of a union-find over the window's nodes and B. Every
cluster has a root, a size (number of nodes), a parity (number of defects mod
2), and a capped flag. The cluster containing B has root B. A cluster is
active when its parity is odd, it does not contain B, and it is not capped.

Each node keeps a growth count per slot. An edge with weight w whose two ends
are nodes u and v is fused when the count of u's slot plus the count of v's
slot is at least w. An edge to B is fused when the count of its node's slot is
at least w. A slot grows only while its edge is not fused, so a count never
exceeds the edge's weight. The order below is written in unit rounds. An
implementation can advance several rounds at once where nothing fuses in
between, as long as the result is the same.

1. Load. Every node starts as its own cluster with its defect. Weight-0 edges
   are fused in ascending (node address, slot) order, each applied as a union
   (step 3).
2. Growth round. Activity is taken for every cluster at the start of the
   round. Every node of an active cluster adds 1 to the count of each of its
   existing slots whose edge is not yet fused. The edges that become fused
   in this round are then reported in ascending (reporting node, slot) order.
   The reporting node of an edge is the endpoint that grew it, or the one with
   the lower address if both did. An edge to B is reported by its node.
3. Union. Each report is applied in order: the roots of both ends are found.
   If they are equal, the report is dropped. Otherwise the edge is a tree edge
   and the clusters merge: the cluster containing B keeps B as root;
   otherwise the larger cluster's root becomes the root, and on equal sizes
   the lower root address. Size and parity add, and the merged cluster is
   capped when its size exceeds CLUSTER_CAP and it does not contain B. A
   cluster that joins B's cluster loses its capped flag.
4. Growth rounds repeat until no cluster is active.
5. Peeling. The tree edges form a forest. A tree edge is a correction exactly
   when removing it leaves a part, not containing B, that holds an odd number
   of defects.

Correlated decoding
-------------------

A Y error on a data qubit flips that qubit's edge in both decoding graphs, so
two independent decodes charge it twice. With CONFIG.CORRELATE set, every
window is decoded twice from one load and with one table. Pass 1 decodes each
type as `Decode order`_ gives, and its corrections are not committed. Every
space-like correction of pass 1 marks a data qubit for the other type. Pass 2
then decodes both types again, with the weight of each marked qubit lowered
to at most W_c, the correlated weight of the graph (TABLE_CORR). Only pass 2 is
committed. With CORRELATE clear, every window is decoded once, W_c is
ignored, and the trace, counters and timing are those of version 1.1.

Marks
~~~~~

Layer l of a window is the same round for both types. A SPACE correction of
pass 1 of type s in layer l marks one data qubit q in layer l:

* a correction on a space slot marks the slot's data qubit;
* a correction on BOUND marks the boundary qubit whose weight after the table
  and the flags, in the graph of type s and in layer l, set the slot's weight
  (`Edges`_), and the canonical boundary qubit when the two weights are
  equal. The correction itself names the canonical qubit, as always.

A TIME correction marks nothing. The mark (l, q) goes to the other type t. In
pass 2, the weight of q in layer l of the graph of type t is min(w, W_c),
where w is its weight after the table and the flags (`Edge weights`_) and W_c
is the TABLE_CORR entry of that graph. The mark therefore lowers the
space-like edge between the two ancillas of type t that contain q, or, when q
is a boundary qubit of an ancilla of type t, only q's own weight, after which
the BOUND slot takes the lower weight of its boundary qubits as usual. A
marked edge of weight 0 is fused at load like every other edge of weight 0.

A mark on a layer that holds no nodes of type t is dropped. These are layer 0
of the type whose bottom is open in window 0, the data-measurement layer of
the final window for the type that the FINAL basis does not measure, and
every layer of a type without a graph. Marks cover every other layer of the
window, the buffer region included.

Mark lists
~~~~~~~~~~

Each type holds the marks that it receives in a list of 256 entries. A dropped
mark is not written to the list and does not count towards the 256. When a
type receives more than 256 marks in one window, its list overflows, and its
pass 2 uses no mark, so it gives exactly the corrections of its pass 1. The
order of the marks in a list is free, and neither pass 2 nor the overflow
depends on it, because a mark only lowers a weight.

The marker of each committed window carries the state of its type's list
(`Trace`_). MARK_OVERFLOWS counts, when a window commits, every type whose list
overflowed in that window. A window in which both lists overflow therefore
counts twice, and a window that does not commit counts nothing.

Limits and mode changes
~~~~~~~~~~~~~~~~~~~~~~~

WINDOW_BUDGET runs from launch to commit, so it covers both passes. A
cluster that is capped and odd when the growth of either pass ends raises
patch lost (cause CAPPED), and the window does not commit. A disable, patch
lost or core reset in pass 1, between the passes or in pass 2 abandons the
window as `Disable`_, `Patch lost`_ and `Core reset`_ describe. Nothing of
the window is committed and its marker does not appear.

CORRELATE is written with the rest of CONFIG, only while the instance is
disabled, so an experiment keeps one mode from enable to disable. W_c is an
entry of the calibration table, so both passes of a window use the W_c of
the generation that its marker names (`Shadow and active copies`_).

Calibration table
-----------------

Every edge weight starts from a calibration table of 4-bit weights in
half-edges (0 to 15). The table holds one weight per data qubit for each
decoding graph and one time-like weight per ancilla, indexed by the qubit
numbering of `Code geometry`_, so software needs no lattice geometry to write
it. It also holds W_c of each graph for `Correlated decoding`_. Every weight
entry resets to 2 and each W_c to 1, so an instance whose table is never
written decodes exactly as version 1.0 while CONFIG.CORRELATE is clear.

Table words
~~~~~~~~~~~

Each table word holds eight entries. Entry i of a table is held in word
floor(i/8), bits 4(i mod 8)+3 to 4(i mod 8).

.. list-table::
   :header-rows: 1

   * - Table
     - Offsets
     - Entry i
     - Weight of
   * - TABLE_X
     - 0x100 to 0x13C
     - data qubit i
     - its space-like edges in the X graph, which correct Z errors
   * - TABLE_Z
     - 0x140 to 0x17C
     - data qubit i
     - its space-like edges in the Z graph, which correct X errors
   * - TABLE_TIME
     - 0x180 to 0x1B8
     - ancilla qubit d*d + i
     - the ancilla's time-like edges
   * - TABLE_CORR
     - 0x1BC
     - graph type i (0 X, 1 Z)
     - W_c, the weight limit of that graph's marked qubits in pass 2 of
       correlated decoding

X ancilla a therefore has TABLE_TIME entry a, and Z ancilla a has entry
n + a, with n = (d*d - 1)/2. At d = 11 the tables hold 121, 121 and 120
entries. Word 15 of TABLE_X and TABLE_Z holds only qubit 120, in bits 3:0,
and its other bits are reserved. TABLE_CORR holds entries 0 and 1 in bits
7:0, and its other bits are reserved. Entries beyond the configured distance
(data qubit d*d and above, TABLE_TIME entry d*d - 1 and above) are stored and
read back, but the decoders ignore them. The numbering depends on
the distance, so write the table for the distance that you configure.

Edge weights
~~~~~~~~~~~~

The weight of an edge in round r is its table entry w, lowered by the flags
of round r.

.. list-table::
   :header-rows: 1

   * - Edge
     - Entry w
     - Weight 0
     - Weight ceil(w/2)
     - Weight w
   * - space-like slot of data qubit q
     - q in TABLE_X (X graph) or TABLE_Z (Z graph)
     - erasure flag of q
     - leakage flag of q, not erased
     - otherwise
   * - time-like edge of ancilla a between rounds r and r+1
     - a's entry in TABLE_TIME
     - round r erased, erasure flag of a, or a hot in round r
     - leakage flag of a, none of the above
     - otherwise

A leaked qubit's weight ceil(w/2) maps 2 to 1, as in version 1.0. A BOUND
slot takes the lower weight of its boundary qubits (`Edges`_). An edge of weight 0,
whether from a flag or from the table, is fused at load (`Decode order`_), so
a table entry of 0 marks a qubit as permanently erased. With every entry at
2, every edge has the weight of version 1.0.

Choosing weights
~~~~~~~~~~~~~~~~

A weight is the log-likelihood ratio of an edge in half-edges. For an edge
whose error probability per round is p, below 0.5, use the rule below with a
scale S that you choose once for the whole table.

::

   w = min(15, round(S * ln((1 - p)/p)))

For TABLE_X, p is the data qubit's probability of a Z error, for TABLE_Z of
an X error, and for TABLE_TIME the ancilla's probability of a measurement
error. With S = 2 the rule gives these weights:

.. list-table::
   :header-rows: 1

   * - p
     - ln((1 - p)/p)
     - S * ln((1 - p)/p)
     - w
   * - 0.001
     - 6.907
     - 13.81
     - 14
   * - 0.01
     - 4.595
     - 9.19
     - 9
   * - 0.1
     - 2.197
     - 4.39
     - 4

Choosing the correlated weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

W_c is the weight that an edge keeps in pass 2 when the other graph has
corrected the same qubit in the same round, which makes a Y error on that
qubit likely. W_c = 0 fuses every marked edge at load, and a W_c at or above
every weight of the graph lowers nothing, so pass 2 then repeats pass 1.

The reference model's correlation study decodes 20,000 memory experiments of
d rounds at each distance, with depolarizing data errors at 0.03 per qubit and
round (X, Y and Z each 0.01) and measurement errors at 0.015, in the Z and X
bases alternately, always with the reset table. Each experiment is decoded
with CORRELATE clear (off) and with CORRELATE set for each W_c. The intervals
are 95% Wilson intervals, the difference is paired over the same runs, and p
is the one-sided exact McNemar test that correlation on gives fewer logical
errors. No mark list overflowed in any run.

.. list-table::
   :header-rows: 1

   * - d
     - W_c
     - Failures
     - Logical error rate
     - 95% interval
     - Off minus on
     - p
   * - 5
     - off
     - 989
     - 0.0495
     - 0.0465 to 0.0525
     -
     -
   * - 5
     - 0
     - 826
     - 0.0413
     - 0.0386 to 0.0441
     - 0.0081 (0.0054 to 0.0109)
     - 2.1e-9
   * - 5
     - 1
     - 741
     - 0.0370
     - 0.0345 to 0.0398
     - 0.0124 (0.0105 to 0.0143)
     - 1.1e-42
   * - 5
     - 2
     - 989
     - 0.0495
     - 0.0465 to 0.0525
     - 0
     - 1
   * - 7
     - off
     - 727
     - 0.0364
     - 0.0338 to 0.0390
     -
     -
   * - 7
     - 0
     - 457
     - 0.0228
     - 0.0209 to 0.0250
     - 0.0135 (0.0110 to 0.0160)
     - 2.0e-26
   * - 7
     - 1
     - 483
     - 0.0242
     - 0.0221 to 0.0264
     - 0.0122 (0.0104 to 0.0140)
     - 1.0e-45
   * - 7
     - 2
     - 727
     - 0.0364
     - 0.0338 to 0.0390
     - 0
     - 1

The table comes from ``python3 -m ambmodel study --d 5,7 --runs 20000`` in
``dv/model``, and ``make test TESTS=model.test_correlate_study`` checks its
first 1,600 runs at d = 7 with W_c = 1. With the reset table, use W_c = 1,
its reset value. W_c of 0 and 1 both lower the logical error rate at d = 5 and
7. W_c = 1 is lower than W_c = 0 at d = 5 by 0.0043 (0.0022 to 0.0063), and
at d = 7 the two differ by 0.0013 in favour of W_c = 0 (-0.0006 to 0.0032),
which is not significant. W_c = 2 lowers no edge of the reset table. The
study covers neither calibrated tables nor distances above 7.

Shadow and active copies
~~~~~~~~~~~~~~~~~~~~~~~~

APB reads and writes of the table words reach a shadow copy. The decoders use
a second, active copy, which changes only when you apply the shadow. Write the
entries that you want to change, then write CTRL with APPLY set. APPLY sets
TABLE_STATUS.PENDING, and the shadow is copied to the active table:

* at once, when CTRL.ENABLE was clear before the write;
* otherwise when the next window commits, before the first round of the
  following window is loaded.

A copy clears PENDING and increments TABLE_STATUS.GENERATION modulo 16. While
PENDING is set, a write to a table word completes with PSLVERR and changes
nothing, so each copy holds exactly what was written before its APPLY. Wait
until PENDING is clear before you write the next table. An APPLY while
PENDING is set has no further effect.

A pending copy is also taken at once when CTRL.ENABLE is cleared. When no
window is left to commit (after the final window has committed, or after
patch lost), a pending copy therefore waits for the disable. A copy taken at
once has been taken before the core performs your next access, so a read of
TABLE_STATUS that follows already shows PENDING clear and the new
GENERATION.

A window is decoded with one table from its first load to its commit. Window
0 of an experiment uses the table that is active at enable, and every later
window the table that is active after the commit of the window before it.
Because the core decides at which commit a copy is taken, every window's
marker carries the generation of its table (`Trace`_).

Expansion
~~~~~~~~~

The active table is expanded, for each graph, into the weights of every
ancilla's edge slots at the configured distance. The expansion runs after
every copy, after every CONFIG write and when CTRL.ENABLE rises, and takes
at most 64 cycles. A CONFIG write during an expansion restarts it with the new
distance. The first load of a window waits until the expansion has finished,
so a copy delays the loading of the next window by at most 64 cycles.

Trace
-----

Each type has a trace port that carries every committed correction of that
type and one marker per window. The port is valid-only. An entry is present
in every cycle in which ``o_trace_*_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Kind
     - Meaning
     - Round
     - Index
     - Generation
     - Marks
   * - 0 SPACE
     - space-like or boundary correction
     - round of the layer
     - data qubit
     - 0
     - 0
   * - 1 TIME
     - time-like correction between rounds r and r+1
     - r
     - ancilla
     - 0
     - 0
   * - 2 MARKER
     - end of a window's corrections
     - first committed round
     - number of committed rounds
     - TABLE_STATUS.GENERATION of the table the window was decoded with
     - [0] APPLIED, [1] OVERFLOW

The mark bits of a marker describe the type's mark list in that window
(`Mark lists`_). OVERFLOW is set when the list overflowed. APPLIED is set when
the type's pass 2 used at least one mark, which is when its list holds a mark
and did not overflow. A type whose marker has APPLIED clear has committed the
corrections of its pass 1. Both bits are zero for a type without a graph and
whenever CONFIG.CORRELATE is clear.

The corrections of one window come in any order, before that window's marker.
A window's X and Z entries may interleave. A marker names the generation of
its own window also when a copy has been taken since that window was decoded,
as at its own commit or at a disable before the marker leaves.

A window that has committed always completes its trace. Every correction of
the window and its marker leave on both ports, also when CTRL.ENABLE is
cleared or the patch is lost before they have all left, and they leave as
soon as they would have without it. No entry of a later experiment leaves
before that marker. A window that is abandoned before its commit (disable or
patch lost) puts nothing on the trace. A core reset cuts the trace off, as
`Core reset`_ describes.

Feed-forward
------------

The Pauli frame holds the committed corrections of the experiment. For round R
and basis b, the observable O_b(R) is the parity of the committed corrections
with round at most R on the support of b's logical operator (X corrections on
row 0 for Z basis, Z corrections on column 0 for X basis).

A request carries a round R, a basis, a raw outcome m and a tag. Requests
are accepted whenever ``o_ff_req_ready`` is high, including while stall is
high, into a FIFO of 16. Responses leave in request order with the request's
tag.

.. list-table:: Feed-forward
   :header-rows: 1

   * - Status
     - Value
     - When
   * - OK
     - 0
     - R <= C < R + 256; outcome = m XOR O_b(R)
   * - LOST
     - 1
     - the request was pending at patch lost or at a disable (also when its
       round has committed), or arrived while the patch was lost or the
       instance disabled; outcome 0
   * - EXPIRED
     - 2
     - round R has been committed but R + 256 <= C, where C is the last
       committed round; outcome 0
   * - INVALID
     - 3
     - the final window has committed and R is at or beyond the FINAL round;
       outcome 0

INVALID is checked before OK, so a request for the FINAL round itself is
INVALID. A request is pending until its response is presented. It waits until
its round has been committed or its status is decided otherwise, and takes
the status that holds when its response is presented. The frame tracker takes a window's
corrections at its commit, so a response does not wait for the window's
entries on the trace ports, and FINAL_OUTCOME is set with the final window's
commit. A core reset discards every pending request, and the sequencer must
then drop its outstanding tags. The final outcome of an experiment is the
raw parity of the FINAL data XOR O_b(F) for the FINAL basis b, which includes
the corrections of the data-measurement layer, and is read
in FINAL_OUTCOME.

Backlog monitor
---------------

Throttle
~~~~~~~~

The throttle level is the highest level that any input asks for.

* Depth: level i (1 to 4) is raised when the queue depth is at least
  THROTTLE_i.RISE, and released when it is below THROTTLE_i.RELEASE. Where
  both hold, the level is raised.
* Service rate: after each commit, the average decode time is updated as
  avg = avg + ((t - avg) >>> AVG_SHIFT), an arithmetic shift that rounds
  down, where t is the window's decode time (`Windows`_). At enable, avg and
  the DECODE_TIME maximum are 0. With window period P = d * ROUND_PERIOD, the
  rate input asks for level 1 from avg >= P until avg < P - RATE_HYST.
* Elapsed time: the window in progress asks for level 1 from elapsed >= P
  until elapsed < P - RATE_HYST. Elapsed is the decode time of the window in
  progress so far, and zero when no window is running.

Inputs are compared in one registered stage, so ``o_throttle_level`` changes
within two cycles of the input that causes it.

Grants
~~~~~~

``i_tinj_req`` is held high until granted. ``o_tinj_grant`` is a one-cycle
pulse. A request seen in cycle t is granted in cycle t+1 when stall is low and
at least GRANT_SPACING of the current level has passed since the previous
grant (level 0 has no spacing). The cycle after a grant never grants, so a
held request at level 0 is granted every second cycle. No grant is issued in a
cycle where ``o_stall`` is high.

Stall
~~~~~

``o_stall`` is high while any cause holds. ``o_stall_reason`` names the
cause with the lowest code. Where the rise and the release of DEPTH both
hold, the DEPTH stall is raised.

.. list-table:: Stall
   :header-rows: 1

   * - Code
     - Reason
     - Rises
     - Releases
   * - 0
     - NONE
     - no cause holds
     -
   * - 1
     - LOST
     - patch lost
     - disable or core reset
   * - 2
     - DISABLED
     - CTRL.ENABLE low, or core reset
     - enable
   * - 3
     - INIT
     - initialization pass running
     - pass ends
   * - 4
     - NO_LINK
     - enable
     - round 0 enters the queue
   * - 5
     - DEPTH
     - depth >= STALL_DEPTH.RISE
     - depth < STALL_DEPTH.RELEASE
   * - 6
     - TIME
     - elapsed >= STALL_TIME
     - the window commits

Patch lost
----------

Patch lost is sticky. It raises IRQ_STATUS.LOST, stalls with reason LOST,
stops decoding without commit, empties the queue, answers pending and new
feed-forward requests with LOST, and discards frames. Clearing CTRL.ENABLE or
a core reset clears it. LOST_CAUSE records every cause seen since enable.

.. list-table::
   :header-rows: 1

   * - Cause bit
     - Event
   * - 0 OVERFLOW
     - record arrives with 256 rounds held
   * - 1 BUDGET
     - window over WINDOW_BUDGET
   * - 2 CAPPED
     - capped cluster still odd when growth ends
   * - 3 LINK
     - more than LINK_LIMIT consecutive erased rounds, or a gap above it
   * - 4 START
     - no round within START_TIMEOUT of enable

Disable
-------

Clearing CTRL.ENABLE ends the experiment at once. A window in progress is
abandoned without commit, the queue is emptied, pending feed-forward requests
are answered with LOST, the carried defects are cleared, and frames are
discarded. A window that has already committed still completes its trace
(`Trace`_). The frame tracker has taken that window at its commit and takes
nothing more after the disable, so FINAL_OUTCOME is valid after the disable
only when the final window committed before it or in its cycle
(`Meeting requests`_).
A pending table copy is taken at the disable.
Setting CTRL.ENABLE again starts a new experiment at round 0. The window tags
and RAM contents need no second initialization pass.

Registers
---------

Registers are 32 bits wide at word addresses. Reads of reserved bits return
zero. These accesses complete with PSLVERR and change nothing:

* an access to an unmapped address;
* a write to a read-only register;
* a write of CONFIG while CTRL.ENABLE is set;
* a write that sets CTRL.ENABLE during the initialization pass;
* a write to a TABLE_X, TABLE_Z, TABLE_TIME or TABLE_CORR word while
  TABLE_STATUS.PENDING is set.

Each condition is taken in the cycle in which the core performs the access.
A write updates only the bytes whose strobe is set.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x414D4251
   * - 0x004
     - CTRL
     - RW
     - [0] ENABLE (0), [1] CLEAR_COUNTERS (writes of 1 clear every counter,
       reads 0), [2] APPLY (a write of 1 requests a table copy, reads 0)
   * - 0x008
     - CONFIG
     - RW
     - [3:0] DISTANCE (11), [4] INIT_BASIS (0 Z, 1 X), [5] CORRELATE (0).
       Writable only while disabled. A distance other than 3, 5, 7, 9 or 11
       completes with PSLVERR.
   * - 0x00C
     - STATUS
     - RO
     - [0] ENABLED, [1] INITIALIZING, [2] RUNNING, [3] DONE, [4] PATCH_LOST,
       [5] STALL, [8:6] STALL_REASON, [11:9] THROTTLE_LEVEL
   * - 0x010
     - LOST_CAUSE
     - RO
     - [4:0] cause bits of `Patch lost`_
   * - 0x014
     - QUEUE_DEPTH
     - RO
     - [8:0] depth, [24:16] peak depth since enable, never below the depth
       of the same read
   * - 0x018
     - COMMIT_ROUND
     - RO
     - last committed round, 0xFFFFFFFF after core reset and from enable
       until the experiment's first commit
   * - 0x01C
     - FINAL_OUTCOME
     - RO
     - [0] VALID, [1] BASIS, [2] OUTCOME, [3] RAW. An enable clears VALID and
       keeps the other bits.
   * - 0x020
     - ROUND_PERIOD
     - RW
     - [15:0] cycles per round (80)
   * - 0x024
     - ROUND_TIMEOUT
     - RW
     - [15:0] cycles (240)
   * - 0x028
     - START_TIMEOUT
     - RW
     - [31:0] cycles (80000)
   * - 0x02C
     - LINK_LIMIT
     - RW
     - [7:0] consecutive erased rounds (8)
   * - 0x030
     - WINDOW_BUDGET
     - RW
     - [15:0] cycles (12000)
   * - 0x034
     - CLUSTER_CAP
     - RW
     - [10:0] nodes (1408)
   * - 0x038
     - HOT_THRESHOLD
     - RW
     - [8:0] events in 256 rounds (128)
   * - 0x03C
     - STALL_DEPTH
     - RW
     - [8:0] RISE (224), [24:16] RELEASE (160)
   * - 0x040
     - STALL_TIME
     - RW
     - [15:0] cycles of the window in progress (8000)
   * - 0x044
     - THROTTLE_1
     - RW
     - [8:0] RISE (64), [24:16] RELEASE (48)
   * - 0x048
     - THROTTLE_2
     - RW
     - [8:0] RISE (96), [24:16] RELEASE (80)
   * - 0x04C
     - THROTTLE_3
     - RW
     - [8:0] RISE (128), [24:16] RELEASE (112)
   * - 0x050
     - THROTTLE_4
     - RW
     - [8:0] RISE (160), [24:16] RELEASE (144)
   * - 0x054
     - GRANT_SPACING_1
     - RW
     - [15:0] cycles (80)
   * - 0x058
     - GRANT_SPACING_2
     - RW
     - [15:0] cycles (160)
   * - 0x05C
     - GRANT_SPACING_3
     - RW
     - [15:0] cycles (320)
   * - 0x060
     - GRANT_SPACING_4
     - RW
     - [15:0] cycles (640)
   * - 0x064
     - RATE
     - RW
     - [15:0] RATE_HYST (80), [18:16] AVG_SHIFT (3)
   * - 0x068
     - DECODE_TIME
     - RO
     - [15:0] average decode cycles, [31:16] maximum since enable
   * - 0x06C
     - TABLE_STATUS
     - RO
     - [3:0] GENERATION (0), [8] PENDING (0)
   * - 0x080
     - FRAMES_OK
     - RO
     - counter
   * - 0x084
     - CRC_ERRORS
     - RO
     - counter
   * - 0x088
     - LENGTH_ERRORS
     - RO
     - counter
   * - 0x08C
     - HEADER_ERRORS
     - RO
     - counter
   * - 0x090
     - DUPLICATES
     - RO
     - counter
   * - 0x094
     - LATE_FRAMES
     - RO
     - counter
   * - 0x098
     - GAP_ROUNDS
     - RO
     - counter
   * - 0x09C
     - TIMEOUT_ROUNDS
     - RO
     - counter
   * - 0x0A0
     - WINDOWS
     - RO
     - committed windows
   * - 0x0A4
     - GRANTS
     - RO
     - T-injection grants
   * - 0x0A8
     - STALL_CYCLES
     - RO
     - cycles with stall high while enabled
   * - 0x0AC
     - FF_REQUESTS
     - RO
     - feed-forward requests accepted
   * - 0x0B0
     - MARK_OVERFLOWS
     - RO
     - committed windows' mark lists that overflowed, one count per type
   * - 0x0C0
     - IRQ_STATUS
     - W1C
     - [0] LOST, [1] DONE (STATUS.DONE rose), [2] STALL (stall rose while
       enabled), [3] FRAME_ERROR (frame dropped for its CRC, length or
       header), [4] THROTTLE (level rose from 0), [5] HOT (0)
   * - 0x0C4
     - IRQ_ENABLE
     - RW
     - same bits (0)
   * - 0x100 + 4w, w = 0 to 15
     - TABLE_X[w]
     - RW
     - X-graph weights of data qubits 8w to 8w+7 as `Table words`_ gives
       (0x22222222). Word 15 holds qubit 120 in bits 3:0 only (0x00000002).
   * - 0x140 + 4w, w = 0 to 15
     - TABLE_Z[w]
     - RW
     - Z-graph weights, same layout as TABLE_X
   * - 0x180 + 4w, w = 0 to 14
     - TABLE_TIME[w]
     - RW
     - time-like weights of entries 8w to 8w+7 (0x22222222)
   * - 0x1BC
     - TABLE_CORR
     - RW
     - [3:0] W_c of the X graph (1), [7:4] W_c of the Z graph (1)

Counters are 32 bits, saturate at 0xFFFFFFFF, and are cleared by core reset
and CTRL.CLEAR_COUNTERS. STATUS.RUNNING is high from enable until the final
window commits or the patch is lost. STATUS.DONE is high from the final
commit until disable. ``o_irq`` is high while any bit is set in both
IRQ_STATUS and IRQ_ENABLE. Reads of the table words return the shadow copy,
and CTRL.APPLY and TABLE_STATUS act as `Shadow and active copies`_ describes.

Reset
-----

Core reset
~~~~~~~~~~

A core reset clears every core register. It returns every entry of the
shadow and active calibration tables to its reset value (2, and 1 for W_c)
and TABLE_STATUS.GENERATION to 0,
and clears TABLE_STATUS.PENDING. While ``i_rst_n`` is low and after
it, ``o_s_tready``, ``o_tinj_grant``, ``o_ff_rsp_valid`` and the trace valids
are low, ``o_stall`` is high with reason DISABLED, and ``o_patch_lost`` is
low. The reset holds ``o_ff_req_ready`` low only while ``i_rst_n`` is low,
and it rises in the first cycle after the reset. Pending feed-forward requests
are discarded without response. After the reset the instance runs its
initialization pass, which clears every tagged RAM in about 260 cycles while
STATUS.INITIALIZING is set. The instance cannot be enabled during the pass. The hot history needs no
clear, because a history row is read only after 256 rounds of the current
experiment have been written over the old contents, and rounds before round 0
count as zero.

The core reset clears IRQ_STATUS and IRQ_ENABLE. ``o_irq`` reaches the APB
side through a synchronizer, so it falls within one ``i_clk`` cycle and three
``i_pclk`` cycles of the reset's start and stays low after the reset.

APB accesses to core registers that start while the APB side sees the core
in reset complete with PSLVERR and read data zero. The core's reset reaches
the APB side through a synchronizer, so an access in flight when the core
reset starts ends within five ``i_pclk`` cycles of the reset's start, which
can be after a minimum-width reset has ended. It ends in one of two ways,
and the order of the reset and the access decides which:

* the core had not yet performed the access: PSLVERR, read data zero, and a
  write has no effect;
* the core had performed it: OKAY with the value read, and a write took
  effect before the reset cleared the register.

It never ends OKAY with other read data. After the core reset ends, the
core's ready indication reaches the APB side between one and three ``i_pclk``
cycles plus one ``i_clk`` cycle later. An access whose setup phase the APB
side samples before then completes with PSLVERR and read data zero, and one
sampled after it completes normally. An access in the first ``i_pclk`` cycle
after the reset ends can therefore take either outcome, but never OKAY with
other read data. The core ignores a request that was in flight across its
reset, so no access is ever carried out late.

APB reset
~~~~~~~~~

An APB reset alone leaves decoding and every core register untouched.
From the first ``i_pclk`` edge of the reset until it ends, ``o_pready`` is
high and ``o_pslverr`` and ``o_irq`` are low. A
core-side access in flight when the APB reset starts completes with the
address and data it started with, and its result is discarded. An access that
starts in the first ``i_pclk`` cycle after the APB reset ends waits with
``o_pready`` low until the previous access has finished on the core side, then
completes normally.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Queue arrival and release in one cycle
     - release first, then the arrival is judged against 256
   * - Frame completing in the cycle the round timer expires
     - timeout first, the frame is late
   * - T-injection request in a cycle where stall rises
     - no grant
   * - Feed-forward request for a round committed in the same cycle
     - answered from the commit, status OK
   * - Feed-forward request in the cycle patch lost is raised
     - LOST
   * - Two fused-edge reports that merge into one root in one cycle
     - the result of applying them in report order
   * - Counter increment and CLEAR_COUNTERS in one cycle
     - clear wins
   * - IRQ_STATUS event and W1C of the same bit in one cycle
     - the event wins, the bit stays set
   * - Register write and a unit reading that register in one cycle
     - the unit sees the new value from the next cycle
   * - CTRL.ENABLE cleared while a window decodes
     - the window is abandoned, nothing of it is committed
   * - CTRL.ENABLE cleared after a window has committed, before its marker
       has left
     - the rest of the window's entries and its marker leave. The frame
       tracker took the window at its commit, so FINAL_OUTCOME is valid when
       it was the final window
   * - CTRL.ENABLE cleared in the cycle the final window commits
     - the window commits (trace, WINDOWS and COMMIT_ROUND) and FINAL_OUTCOME
       is valid, and STATUS.DONE and IRQ_STATUS.DONE stay clear
   * - Patch lost and window commit in one cycle
     - patch lost wins, the window is not committed
   * - CTRL.APPLY in the cycle a window commits
     - PENDING is set, and the copy waits for the next commit
   * - CTRL.APPLY while PENDING is set, also in the cycle a copy is taken
     - no further effect, one copy and one generation step
   * - Table word write in the cycle a pending copy is taken
     - PSLVERR, because PENDING is still set in that cycle
   * - CTRL write that sets ENABLE and APPLY together while disabled
     - the copy is taken at once, and the experiment starts with the new
       table
   * - CTRL.APPLY pending and CTRL.ENABLE cleared
     - the copy is taken at the disable
   * - CONFIG write during an expansion
     - the expansion restarts with the new distance
   * - CTRL.APPLY and a core reset
     - the access ends as `Core reset`_ gives for an access in flight, and
       the reset then returns both tables to their reset values, GENERATION
       to 0 and PENDING to 0 either way
   * - CONFIG write that sets or clears CORRELATE while CTRL.ENABLE is set
     - PSLVERR, CONFIG is unchanged, and the experiment keeps its mode
   * - CTRL.APPLY of a new TABLE_CORR while a window decodes with
       correlation on
     - the window finishes both passes with its own table and W_c, the copy
       is taken at its commit, and the next window uses the new W_c. Each
       marker names the generation that decoded its window
   * - CTRL.ENABLE cleared between pass 1 and pass 2
     - the window is abandoned, nothing of it is committed, and
       MARK_OVERFLOWS does not count it

Latency and throughput
----------------------

At d = 11 with 1% of stabilizers flipping per round, the mean decode time per
window per type is at most 600 cycles, and the 99th-percentile feed-forward
latency, from the last frame of the window that commits the requested round
to the response, is at most 800 cycles. After a 40-round burst at 10%
density, the queue depth peaks below 192 rounds and returns below
THROTTLE_1.RELEASE within 400 rounds, and level 1 rises within 8 cycles of
the depth reaching THROTTLE_1.RISE. These figures hold with the reset table.
They also hold when every qubit has its own error rate, spread log-uniformly
over a factor of 10 around the mean rate of the load, these rates drive the
faults, and the table is made from them by the rule of `Choosing weights`_. A
burst adds faults at one rate on every qubit.

The same figures hold with CONFIG.CORRELATE set and W_c = 1, with both
tables, when the data errors are depolarizing (X, Y and Z equally likely) at
the rate that flips 1% of stabilizers per round, or 10% in the burst. The
decode time of a window then counts both passes.
