Band buffer
===========

The band holds the rows that the motion search and the spatial filter need,
and it turns them into proxy pairs for ``stn_me`` and window beats for
``stn_snr``. It has two rings of single-port row RAMs, one row per RAM, and
every RAM holds RING_DEPTH entries of E = 4P pixels. The current ring has 16
rows and the reference ring 16 + 4R. Row counts are free-running 8-bit
numbers, and a ring slot is the count modulo the ring size.

Structure
---------

================== ==========================================================================
Module             Contents
================== ==========================================================================
``stn_band``       frame queue (four frames, context and ring count of row 0), wiring
``stn_band_cur``   entry assembly and write stage of the current ring, row flags
``stn_band_ref``   reference fill and write stage of the reference ring, row poison
``stn_band_rows``  row RAMs of one ring and its pair read, one instance in each ring
``stn_band_fetch`` window walker: reads the tap rows of each output row, entry by entry
``stn_band_mc``    MC walker: vector read, reference entry reads, eight MC pixels per block
``stn_band_out``   window builder: sliding window, output beat, row releases
================== ==========================================================================

The band and its ring, walker and builder modules take PIXELS_PER_CLOCK,
MAX_WIDTH, SEARCH_RANGE and ADDR_WIDTH, the parameters that the derived sizes
of the include file need. ``stn_band_rows`` takes only its ring size, entry
width, depth and the width of the side bits that travel with a pair.

We split the output side into two walkers and a follower. The window walker
and the MC walker each step through the frames of the frame queue on their
own and fill a queue (four entries and eight blocks). The window builder
takes one entry at a time and never looks at the configuration, because every
queued entry carries what it needs: the row flag, first and last entry of the
row, the last beat, SOF, the context and the release bits. Because the
walkers run ahead, the builder crosses rows and frames with no gap.

Ingress and pairs
-----------------

Four ingress beats make one entry, and a short last entry is padded with
zeros. The entry is written one clock after its last beat is accepted. When
the row is odd within its frame, the same entry of row s − 1 is read from its
RAM in that clock, and the pair leaves one clock later with the even row in
the low half. Both rings do this in ``stn_band_rows``, which also gives the
walker's read (window or MC) the RAM in every clock without a write or pair
read. H is even, so row parity is the parity of the ring count on both
sides. The reference side counts from zero after ``regs_flush``.

``band_ready`` and ``band_fill_ready`` change only before the first beat of a
row. A row starts when the ring has a free row and, for an odd row, when fewer
than CPROXY_ROWS (RPROXY_ROWS) proxy rows are held by ``stn_me``. Neither the
ring nor a proxy credit is ever overdrawn, so on the current side we compare
the consumer's count for equality with a registered limit (started count minus
the size), and ``band_ready`` waits on nothing wider. On the reference side the
gate is a flop computed from the counts after the current clock, which is
safe because the release counts only grow between flushes. The ingress side
also waits when three frames are queued, which two open frames never reach.

Output rows
-----------

The window walker starts row y of a frame when min(y + 10, H) rows of the frame
are complete. It reads entry e of the distinct tap rows y − 4, y − 2, y, y + 2
and y + 4 (mirrored) in one clock and selects the five window rows after the
RAM, so a mirrored tap costs no second read. Each entry of a tap row is read
once per output row. The builder keeps, per window row, the last four pixels
of entry e − 1, entry e and the first four pixels of entry e + 1 (the head of
the entry queue), which covers the P + 8 columns of every beat of entry e.
The left mirror is built into the tail when entry 0 is loaded, and the right
mirror (columns W to W + 3 take W − 2 to W − 5) is patched into the last entry
when it is loaded.

The MC walker reads the vector of every block (``band_vec_raddr`` =
{block row count bit 0, block column}) once ``me_vec_rows`` shows the block
row. It clamps the reference row and the block's columns to the frame, as the
reference model does, finds the entry of the leftmost needed pixel and reads
that entry and, when the block spills over, the next one. Two entries are held
with tags, so a block reads only the entries it does not hold yet. A frame
without REF_PRESENT reads no reference row and gets zero MC pixels, but its
vectors are still read for SIDE_POISON.

Beat timing
~~~~~~~~~~~

============================================ ======================================
Step                                         Clocks
============================================ ======================================
window read to entry queue head              2
entry queue head to loaded line              1 (a pop)
loaded line to output register               1
vector address to block queue head           7, or 8 with two reads
output register to ``band_win_valid``        0, the beat issues while tnr_credit is high
last beat of a row to the release counts     1 (the ingress gate sees it at once)
============================================ ======================================

``band_win_valid`` is the output register's valid ANDed with ``tnr_credit``,
so a beat is only seen in a cycle with credit and the next beat is loaded in
that cycle. ``tnr_credit`` must not depend on ``band_win_valid`` in the same
cycle, or a combinational loop is formed.

Releases
~~~~~~~~

The counts move one clock after the last beat of output row r is issued. The
current ring's gate takes the released rows into account in the issue clock
itself, because with rows of four or five beats the loop from release to the
next window read is otherwise one clock longer than a row.

- current ring: row r − 4 (r ≥ 4), and rows H − 5 to H − 1 after the last row,
- reference ring, REF_PRESENT frames only: row r − 2R (r ≥ 2R), and rows
  H − 1 − 2R to H − 1 after the last row,
- ``band_vec_done``: after rows 8k + 7 and H − 1.

A REF_PRESENT frame owns the next H rows of the reference ring, so the MC
walker advances its reference slot only for such frames. ``regs_flush`` clears
the reference counts, slots and ``band_ref_released``.

One access per RAM
------------------

Every row RAM is touched at most once per clock, and this follows from the row
schedule alone. Live counts lie between the released and the started count,
at most one ring apart, so two live rows never share a slot.

- Current ring: the write takes row s and the pair read row s − 1. The window
  walker started row y only with min(y + 10, H) rows complete, so its taps are
  at most y + 4 ≤ s − 6 in the same frame, or rows of an earlier frame. A tap
  row stays until output row min(i + 4, H − 1) has been issued, which is after
  the walker's last read of it.
- Reference ring: the fill writes row f and the pair read takes f − 1 for odd
  f. The vectors of block row k exist only after every reference row up to
  min(8k + 7 + 2R, H − 1) was filled and paired. MC reads take rows up to
  y + 2R ≤ 8k + 7 + 2R, and when f is the row just above that bound it is even,
  so it has no pair read. The MC fetch itself reads one RAM per clock.

The checker ``stn_band_chk`` asserts the rule on the per-RAM requests
(``cur_wr_req``, ``cur_pair_req``, ``cur_win_req``, ``ref_wr_req``,
``ref_pair_req``, ``ref_mc_req``) and that window and pair reads only name
complete current rows.

Corner cases
------------

- H = 8: output row 0 waits for all eight rows, the frame is one block row,
  and the last row releases five current rows and 2R + 1 reference rows.
  Near both edges several taps name one row, which is read once.
- W = 16 with P = 4: a row is one entry, first and last at once. The tail
  mirror and the right patch both come from that entry, and the head is the
  patch itself.
- W = 20 with P = 4: the last entry has one beat and four pixels, and its
  patch takes pixel 15 from the tail. The last block is four pixels wide, its
  MC block is popped on the row's last beat, and a row needs at most five MC
  reads, so it keeps one beat per clock.
- P = 2: an entry is eight pixels and one block, and a block takes four beats.
  The right patch then lands in the entry's upper group or in the head.
