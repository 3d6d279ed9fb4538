Formal proofs
=============

We prove the FIFO, the read burst splitter and the write master with
SymbiYosys at small sizes. Each proof is a harness module that instantiates the
unit, drives its inputs freely under a few assumptions and checks immediate
assertions every clock. All proofs below are complete k-induction proofs, so no
result depends on a bound. Every harness also has cover statements, which we
run as a separate task to show that the interesting states are reachable and
the assumptions do not block the design.

``formal/run_formal.sh`` runs every task and prints one line per task and a
count of passes and failures. A task that times out (120 s), errors or ends
undecided counts as failed. The same properties are written as concurrent
assertions in the simulation checkers ``stn_formal_fifo_chk``,
``stn_formal_ar_chk`` and ``stn_formal_wr_chk``, which are bound to the same
units.

Results
-------

Run on 8 cores with the bitwuzla solver:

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

ADDR_WIDTH is 32 in every proof. The whole run takes about 70 s. No assertion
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
