Formal proofs
=============

We prove the FIFO, the read burst splitter and the write master of
``stn_top``, the frame contexts, the output FIFO and the row ring of the
demosaic, and the pairing, the two rings and the output FIFO of the HDR
merge, with SymbiYosys at small sizes. Each proof is a harness module that instantiates the
unit, drives its inputs freely under a few assumptions and checks immediate
assertions every clock. All proofs below are complete k-induction proofs, so no
result depends on a bound. Every harness also has cover statements, which we
run as a separate task to show that the interesting states are reachable and
the assumptions do not block the design.

``formal/run_formal.sh`` runs every task and prints one line per task and a
count of passes and failures. The tasks run side by side, one per core, each
in its own folder. Under ``make ci`` each task takes a job slot from make's
jobserver, which the other phases share. A task that times out (120 s), errors, ends undecided or
leaves no result counts as failed. The same properties are written as concurrent
assertions in the simulation checkers ``stn_formal_fifo_chk``,
``stn_formal_ar_chk`` and ``stn_formal_wr_chk`` (``dv/checkers/stn_formal_chk.sv``)
and ``stn_dm_formal_regs_chk``, ``stn_dm_formal_fifo_chk`` and
``stn_dm_formal_ring_chk`` (``dv/checkers/stn_dm_formal_chk.sv``), and the
HDR checkers of the section HDR merge, which are bound to the same units. In simulation the assumptions of a proof become
assertions, so the tests check that the rest of the block keeps them.

Results
-------

Run on 8 cores with the bitwuzla solver. The demosaic's tasks are in the
section Demosaic below.

======================== ======================================== ============= ======= ========
Task                     Size                                     Method, k     Result  Time
======================== ======================================== ============= ======= ========
stn_fifo/depth2          DATA_W 4, DEPTH 2                        induction, 10 proved  1.2 s
stn_fifo/depth3          DATA_W 4, DEPTH 3                        induction, 10 proved  1.3 s
stn_fifo/depth4          DATA_W 4, DEPTH 4                        induction, 10 proved  1.2 s
stn_fifo/depth8          DATA_W 4, DEPTH 8                        induction, 10 proved  1.4 s
stn_fifo/reach4          DEPTH 4                                  cover, 12     reached 0.9 s
stn_refrd_ar/reads2      MAX_READS 2, rows of 256 pixels          induction, 8  proved  4.6 s
stn_refrd_ar/reads3      MAX_READS 3, rows of 256 pixels          induction, 8  proved  5.2 s
stn_refrd_ar/reads8      MAX_READS 8, rows of 256 pixels          induction, 8  proved  4.4 s
stn_refrd_ar/reads16     MAX_READS 16, rows of 256 pixels         induction, 8  proved  4.1 s
stn_refrd_ar/reach3      MAX_READS 3                              cover, 16     reached 0.8 s
stn_wr/prove             P 2, MAX_WIDTH 256, MAX_HEIGHT 64        induction, 2  proved  31.5 s
stn_wr/reach             same                                     cover, 16     reached 4.4 s
stn_wr_pack/ppc2         P 2, MAX_WIDTH 256                       induction, 4  proved  0.7 s
stn_wr_pack/ppc4         P 4, MAX_WIDTH 256                       induction, 4  proved  1.0 s
stn_wr_pack/reach        P 4                                      cover, 12     reached 0.8 s
======================== ======================================== ============= ======= ========

ADDR_WIDTH is 32 in every proof. The whole run, the demosaic's and the HDR
merge's tasks included, takes about 7 minutes on an idle machine. No assertion
failed on the RTL. As a check of the harnesses we broke each unit by hand in
a scratch copy (the FIFO's full test, pointer wrap and stored data, the read
credit compare, the 4 KB tail test, the ``wlast`` compare, the B credit, the W
credit, the AW length and the packer's page and length limits), and every
change made its proof fail.

FIFO
----

The harness follows one push, chosen by a free input, until it leaves. It
records the data and the number of entries ahead of it, and asserts that the
same data is at the output exactly when that count reaches zero. Because the
watched push can be any push, this proves that nothing is lost, duplicated or
reordered. The other assertions are:

- ``level`` never exceeds DEPTH, changes by exactly push minus pop, and
  ``in_ready`` and ``out_valid`` follow it.
- No push is accepted while the FIFO is full.
- With ``out_ready`` held high and no input offered, the FIFO is empty after
  DEPTH clocks.

DEPTH 3 covers the pointer wrap of a depth that is not a power of two (the
row queue at MAX_READS = 3, for example).

Read burst splitter
-------------------

``stn_refrd_ar`` is proved on its own ports. Row commands are free apart from
a length of 1 to ceil(12·MAX_WIDTH/128) beats and an end below the top of the
address space. ``read_done`` may only come for a burst already accepted on AR.
The assertions are:

- Bursts accepted on AR minus bursts finished never exceed MAX_READS, and the
  unit's own count equals that number plus the burst waiting in the AR
  register.
- ``arlen`` is at most 15, and no burst crosses a 4 KB boundary.
- Each burst starts where the previous burst of its row ended and lies inside
  its row, and the last burst ends exactly at the row end.
- ``arvalid``, ``araddr`` and ``arlen`` hold until ``arready``, and the fixed
  AR fields match the interface specification.

Note that the splitter relies on rows of at least one beat. A command of zero
beats would give a 16-beat burst. It cannot occur, because a legal width
gives a stride of at least 2 beats and illegal frames are dropped at the
ingress.

Write master
------------

The write master is proved with the packer cut out: the proof script turns
``stn_wr_pack`` and ``stn_wr_badmap`` into free outputs. The packer's outputs
are constrained by its contract, which ``stn_wr_pack`` proves separately:

- a descriptor comes with the last word of its burst, and its length is the
  number of words sent since the previous descriptor,
- a burst has at most 16 words and stays within a 4 KB page,
- the packer never offers a word, descriptor or row flag that would not be
  taken.

Leaving the bad map free only adds behaviour, because its grant merely delays
a response. The environment keeps the blend's credit (no beat arrives while
the input FIFO is full) and answers B only for a complete W burst. The
assertions are:

- Every burst accepted on AW has all its words in the W data FIFO. The
  harness counts words pushed and words claimed by AW, and the claimed count
  never passes the pushed count.
- W beats of a burst start only after its AW has been accepted, and
  ``wlast`` is set exactly on beat ``awlen`` of the burst. The harness follows
  one loaded burst, chosen by a free input, through AW and W.
- At most 8 bursts await a B response, and neither the burst-length queue nor
  the response queue is pushed while full (their ready outputs are not used
  by the unit).
- AW and W hold until accepted, ``awlen`` is at most 15, no write burst
  crosses a 4 KB boundary, and every strobe is set.

Induction needs invariants that tie the harness counters to the queues. The
most useful one records, for every queued descriptor, the word count just past
its last word, so neighbouring entries differ by one burst. A plain sum over
the descriptor queue gave the same result in principle but left the solver
running for more than 5 minutes.

Limits
------

- The FIFO data is 4 bits wide. The proof does not depend on the width.
- The packer proof covers burst lengths, pages and handshakes only. The
  packing of pixels into words, the row length of S words and the row address
  are left to simulation.
- The bad map, the buffer status (``wr_buf_seq``, ``wr_buf_rows``), the
  response handling and the fetch's job, row and unpack logic are not
  proved.
- The only progress property is the FIFO drain bound.
- Yosys with ``read_slang`` ignores the ``anyseq`` attribute and ties such a
  register to an undefined constant, so a free harness variable must be an
  input of the harness top module.

Demosaic
--------

The demosaic proofs follow the same pattern. Each harness drives the unit
from free inputs, and a small set of assumptions stands for the rest of the
block.

======================== ========================================= ============ ======= ======
Task                     Size                                      Method, k    Result  Time
======================== ========================================= ============ ======= ======
stn_dm_regs/prove        P 2, MAX_WIDTH 32, MAX_HEIGHT 16          induction, 4 proved  3.9 s
stn_dm_regs/reach        same                                      cover, 24    reached 8.1 s
stn_credit_fifo/depth3   DATA_W 4, DEPTH 3, two slices             induction, 2 proved  1.1 s
stn_credit_fifo/depth5   DATA_W 8, DEPTH 5, slices of 3, 3, 2      induction, 2 proved  1.5 s
stn_credit_fifo/depth40  DATA_W 4, DEPTH 40, two slices            induction, 2 proved  51.2 s
stn_credit_fifo/reach5   DEPTH 5                                   cover, 16    reached 1.8 s
stn_ring/interp_w1       ROWS 5, HALF 1, EXT_ALLOC 1, WORD_BEATS 1 induction, 4 proved  3.1 s
stn_ring/interp_w2       ROWS 5, HALF 1, EXT_ALLOC 1, WORD_BEATS 2 induction, 4 proved  3.5 s
stn_ring/raw_w1          ROWS 8, HALF 2, EXT_ALLOC 0, WORD_BEATS 1 induction, 4 proved  5.4 s
stn_ring/raw_w3          ROWS 8, HALF 2, EXT_ALLOC 0, WORD_BEATS 3 induction, 4 proved  5.1 s
stn_ring/lead_w1         ROWS 6, HALF 1, LEAD 3, EXT_ALLOC 0       induction, 4 proved  3.8 s
stn_ring/lead_w2         ROWS 6, HALF 1, LEAD 3, EXT_ALLOC 1,      induction, 4 proved  3.6 s
                         WORD_BEATS 2
stn_ring/reach_interp_w2 ROWS 5, HALF 1, WORD_BEATS 2, P 4         cover, 48    reached 24.2 s
stn_ring/reach_lead_w1   ROWS 6, HALF 1, LEAD 3, P 4               cover, 48    reached 33.7 s
======================== ========================================= ============ ======= ======

The ring proofs run at P 2 with MAX_WIDTH 16 (8 beats per row), one bit per
pixel and frame heights of 8 to 16 rows. WORD_BEATS 3 leaves a partial word
at every row end. The cover task of the ring runs at P 4 (4 beats per row),
so that a frame end is reached within 48 clocks. All proofs are complete
k-induction proofs. No assertion failed on the RTL. We broke each unit by hand
in a scratch copy (the grant's context test, the close's context, the height
parity test, the credit's release on pop, the credit taken from the old free
count, the ring's free test, the ring's readiness compare and the release
count at a frame end). Every change made its proof fail, and a bounded run of
the broken copy found a trace that breaks an assertion.

Frame contexts
~~~~~~~~~~~~~~

``stn_dm_regs`` is proved with APB and every other input free. The harness
follows the contexts at the ports: a context is open from the clock after its
grant until the clock after the ``out_frame_done`` that closes it. The
environment keeps these rules, which the ingress and the output cell follow:

- ``ing_sof_req`` stays high until its answer and is low in the clock after
  it.
- ``out_frame_done`` names an open context, the older one when both are open.

The assertions are:

- A grant names the next context in turn, and that context is closed.
- A context's registers change only in the clock of its own grant, and then
  hold the registers of the clock in which the request rose. A context is
  therefore never reloaded while a beat of its frame can be in the block.
- A request whose registers hold an illegal geometry is dropped exactly 2
  clocks after it rises. The harness checks legality on its own copy of the
  width and height.
- A legal request is granted in clock max(t + 3, f + 1), where t is the clock
  in which the request rose and f the first clock from t on in which the next
  context is closed at the ports. A request that finds a context free is
  therefore granted 3 clocks after it rises, and a request that waits is
  granted 2 clocks after the ``out_frame_done`` that frees its context.
- Because frames close in order, a free context is always the next one, so a
  request waits only while both contexts are open.

Output FIFO
~~~~~~~~~~~

``stn_credit_fifo`` is proved on its own ports. The harness counts beats in
flight, which are reserved and not yet written. The environment reserves only
against ``in_credit`` and writes only while a beat is in flight, as the chroma
ring and filter do. The assertions are:

- Free entries, filled entries and beats in flight add up to DEPTH in every
  clock, so a reserved beat always finds its entry.
- ``level`` never exceeds DEPTH, and no beat is written while the FIFO is
  full.
- ``in_credit`` is high exactly when the free count is above zero, except in
  the first clock after reset, when it is low.
- Both one-hot pointers match the harness's indices, and the read pointer
  trails the write pointer by ``level``.
- One write, chosen freely, is followed until it leaves, with the tagged token
  of the ``stn_fifo`` proof. Its data are in every slice of its entry and
  leave exactly when every entry ahead of it has left.

DEPTH 40 is the demosaic's depth, and DEPTH 3 and 5 make the slices uneven.

Row ring
~~~~~~~~

``stn_ring`` is proved with one store and one schedule (RINGS 1), in the
interp ring's shape (external allocation) and the raw ring's shape (own
allocation). ``dst_free`` and ``dst_ready`` are free, so the window may stall
at any beat. The environment is:

- Both contexts hold one legal geometry for the whole run.
- A row has at most MAX_WIDTH/P beats.
- With EXT_ALLOC 1 the producer allocates only while ``ring_free`` is high and
  starts a row only after it has allocated it.

The harness counts rows allocated, written, started as a center and
released, with the slot of the next of each, and keeps the mask of slots that
hold a complete row that is not yet released. The assertions are:

- Released ≤ complete ≤ allocated and allocated − released ≤ ROWS, in the
  ring's own CNT_W-bit counters.
- While a row streams, and in the clock it starts, every slot of its read
  mask holds a complete row that is not released, and none of them is
  written.
- No complete row is written before it is released, and no row RAM is read
  and written in one clock.
- The k-th row start takes stream row k as its center: the planned slot is
  slot k of the rotation, the center is in the read mask, and the rows up to
  the window's lowest row are complete.
- A row starts only when LEAD rows below its center, or the frame's rows
  below it where fewer are left, are complete. The lead tasks prove this and
  every assertion above with LEAD 3 and a window of 3 rows.

Induction needs the schedule's state tied to the counts: the rows kept above
the center, the rows of the frame left below it, the descriptor of the
planned row and the release of the streaming row. These are asserted as
well.

Note that the proof script marks the functions of ``stn_ring_sched`` as
``automatic`` in its own copy of the file. With a static function, read_slang
shares the arguments of ``rotate`` between the two processes that call it and
reports multiple drivers for ``plan_slot``. The change does not alter the
function's results, and the proof fails to build if the function is renamed.
Declaring the function automatic in the RTL would remove the step.

Limits of the demosaic proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The ring proof keeps the geometry fixed. In the block a context is only
  reloaded once its frame has left, but a change of geometry between frames
  is left to simulation.
- The ring's data path (word packing, the held words, the window row select
  and its mirror) is not proved. The unit test of the ring and the demosaic
  tests compare it with the model.
- No progress property is proved for the ring or the output FIFO. For the
  frame contexts the answer bound is exact.
- Statistics, interrupts and register reads of ``stn_dm_regs`` are not proved.
- The output cell's framing around the FIFO and the filter's use of credits
  are covered by simulation only.

HDR merge
---------

The HDR proofs follow the same pattern, and their checkers are
``stn_hdr_formal_fifo_chk`` and its neighbours in
``dv/checkers/stn_hdr_formal_chk.sv``, bound in the HDR testbench by
``dv/checkers/stn_hdr_formal_bind.sv``. The HDR cases therefore check each
rule of the environments below as an assertion on the whole block, except
the sizes, which are PAIR_WINDOW and the ring proof's fixed geometry.

======================== ========================================= ============ ======= ======
Task                     Size                                      Method, k    Result  Time
======================== ========================================= ============ ======= ======
stn_hdr_pair/prove       PAIR_WINDOW 0 to 7, heights 8 to 16       induction, 4 proved  4.2 s
stn_hdr_pair/reach       same                                      cover, 30    reached 33.3 s
stn_hdr_ring/p4          P 4, MAX_WIDTH 32, WORD_BEATS 5           induction, 2 proved  39.9 s
stn_hdr_ring/p2          P 2, MAX_WIDTH 32, WORD_BEATS 10          induction, 2 proved  39.9 s
stn_hdr_ring/reach_p4    P 4, MAX_WIDTH 32                         cover, 44    reached 42.2 s
stn_credit_fifo/hdr40    DATA_W 4, DEPTH 40, one slice             induction, 2 proved  36.0 s
======================== ========================================= ============ ======= ======

Pairing
~~~~~~~

``stn_hdr_pair`` is proved with its two ``stn_hdr_pair_stream`` units on its
own ports. PAIR_WINDOW is a free input of at most 7 that may change in any
clock, as a register write can. The harness follows the pairs from the
grants and closes, and each stream's open frames, rows of the newest pair
and owed frame ends from the answers, frame end pulses and ring beats. The
environment keeps these rules, which the ingresses, the rings and
the output cell follow:

- A frame-start request stays high until its answer and is low in the clock
  after it.
- A stream writes beats only into its oldest open frame, with that frame's
  context, and a frame's last beat is also a row's last beat.
- A context closes only when it is open and both streams have ended their
  frames of it.
- A loaded context holds a legal height, which changes only in the clock
  after a grant of that context.
- While a stream still has a frame older than the newest pair open, the
  other stream has written at most 3 rows of the newest pair. This follows
  from the lockstep rings (HDR merge design specification, section Row
  flow). The older frame has at most H − 1 rows complete, so at most H − 7
  of its rows are released, and a ring of 10 rows then leaves the other
  stream at most 3 rows past that frame.

The assertions are:

- Every answer (``regs_*_sof_ack``, with ``regs_*_sof_drop`` or
  ``regs_*_sof_skip`` or neither) comes for a pending request, never with
  both flags. Since the request falls after its answer, each request gets
  exactly one.
- A request is answered within 4 clocks, not counting the clocks in which
  the pair it waits for waits for a free context or for its partner, the
  stream owes a padded frame, or the stream's silence count ends its frame.
  The wait for the partner is bounded by the window below, the wait for a
  context depends on the output and the wait for a padded frame on the
  stream's own open frame. A silence end holds an answer for one clock. The
  cover task reaches the bound.
- A grant names the next context in turn, and that context is closed. At
  most two pairs hold a context.
- A pair leaves its window in the clock with n = PAIR_WINDOW at the latest,
  where PAIR_WINDOW is the value of the clock before, so the window lasts at
  most PAIR_WINDOW + 1 clocks.
- PAIR_MISSED at an expiry is set only for a stream that is not a member of
  the pair and whose request did not rise between the opening and the
  expiry while the window was open. A skip answer goes only to a stream
  that was absent from the newest legal pair while its request waited.
- No stream is granted a frame while it owes a padded frame, and no stream
  opens a pair while it owes one. The second needs the row limit of the
  environment, and it is why the pairing has no wait for an opener's
  padded frame.

Induction needs the unit's state tied to the harness: the open frames and
their contexts, the rows of the newest pair, the owed frame ends and the
absent streams, and for each pending request whether it is decided, held in
its stream or waiting in the forming pair, with the counted clocks each of
these states allows. A held grant always names the newest pair, and a stream
that owes a padded frame has exactly one open frame, of the other context,
so the next grant waits until that frame has ended.

Rings
~~~~~

The ring harness builds ``stn_hdr_ring``'s read side from the same cells: two
``stn_ring_store`` instances with their own allocation and one
``stn_ring_sched`` with RINGS 2 that reads both, at ROWS 10, HALF 3 and
HDR_WORD_BEATS whole beats per word, all taken from the HDR include files.
Pixels are one bit wide. WORD_BEATS 5 at P 4 leaves a partial word in every
row of 8 beats, and the free width lets rows of 4 beats hold one partial
word. ``dst_free`` is tied high and ``dst_ready`` is free, as the output
credit is. The environment is:

- Both contexts hold one legal geometry for the whole run, with heights of
  8 to 16 rows.
- A row has at most MAX_WIDTH/P beats.
- Row n carries the same context in both streams, as the pairing gives
  every pair H rows in each ring. The harness keeps the context of each
  stream's row in every slot, and only a row's last beat counts.

The assertions are, for each ring:

- Released ≤ complete ≤ allocated ≤ released + 10, in the ring's own
  CNT_W-bit counters, and the ring allocates exactly the rows it has begun.
- Every slot the window reads, while a row streams and in the clock it
  starts, holds a complete row that is not released and is not written.
  No RAM is read and written in one clock, no slot is read that holds no
  complete row, and no complete row is written before its release.

and for the two rings together:

- Both rings have released the same number of rows, so a slot holds the
  same stream row in both, and every slot the window reads is complete in
  both rings and holds rows of the same context. Since both rings are read
  with one request, one address and one select, they read the same word of
  the same row of the same pair.
- Neither stream has written more than 10 rows ahead of the other.

The schedule's state is tied to the counts as in the demosaic's ring proof.
The cover task reaches a full ring that refuses a row, a stream 4 rows ahead
of the other at a row start, a read while the other ring writes, and a
release.

In the HDR testbench the checker also asserts that each stream's rows follow
frames of the context's height with contexts in turn, and that every window
row has the context of its center row, so there equal contexts mean the same
frame.

Output FIFO
~~~~~~~~~~~

The HDR merge's output cell (``stn_stream_out``) keeps HDR_OUT_DEPTH (40) beats in one ``stn_credit_fifo``
with the default MAX_ARRAY_BITS, so each entry is a single slice. The task
hdr40 runs the harness of the demosaic's output FIFO at that depth and
slicing, with the same environment and assertions. Free entries, filled
entries and beats in flight add up to 40 in every clock, and no beat is
written into a full FIFO. In the HDR testbench the checker is bound to the
block's only credit FIFO, where ``in_reserve`` is ``ring_issue`` and
``in_valid`` is ``merge_valid``.

No assertion failed on the RTL. As a check of the harnesses we broke the
pairing's context test at the grant and the ring store's free test in a
scratch copy, and both changes made their proofs fail.

Limits of the HDR proofs
~~~~~~~~~~~~~~~~~~~~~~~~

- The pairing proof runs with PAIR_WINDOW up to 7 and heights up to 16. The
  bound on the answer does not depend on either, and the window bound is
  stated in PAIR_WINDOW.
- The answer bound leaves out the clocks spent waiting for a context, for
  the stream's own open frames to end before its padding and for the
  partner. Progress of the output and of the ingress is left to simulation.
- The silence count, the late partner's H/2 row limit and the error bits
  other than PAIR_MISSED are not proved.
- The ring proof keeps one geometry and proves that both rings read the
  same row with the same context. That the rows of a window belong to the
  center's frame is checked in simulation only.
- The ring data path and the window flags are not proved.
