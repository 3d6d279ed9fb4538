Reference writeback and fetch
=============================

``stn_wr`` packs every output row into 128-bit words, writes it to the frame's
buffer and reports per buffer how many rows have all their write responses.
``stn_refrd`` reads a finished frame back, row by row, into the reference ring
of ``stn_band``. The two units meet only through ``wr_buf_seq``,
``wr_buf_rows`` and the bad-bit query. The port lists and the memory layout are
those of the design specification (Writeback and fetch, Unit interfaces) and the
interface specification (Reference frames in memory).

Structure
---------

==================== =============================================================
Module               Contents
==================== =============================================================
``stn_wr``           input FIFO, context fields, W data and descriptor FIFOs, AW
                     and W channels, response handling, buffer status
``stn_wr_pack``      row packer, burst splitter, row flag requests
``stn_wr_badmap``    bad-row RAM with its arbiter
``stn_refrd``        job capture and queue, row start, bad-bit query, row queues,
                     read data slice
``stn_refrd_ar``     burst splitter, read address register, read credits
``stn_refrd_unpack`` read beats into ring entries, poison, ``rd_err``
==================== =============================================================

================= ============================ ===========================================
Queue             Depth                        Holds
================= ============================ ===========================================
writer input      WR_IN_DEPTH (64) beats       output beats with ctx, sof, eol, eof, flag
W data            32 words                     packed words
descriptors       8 bursts                     bursts complete in the W data FIFO
burst lengths     WR_OUTSTANDING (8) bursts    ``awlen`` of every loaded burst, for ``wlast``
response info     WR_OUTSTANDING (8) bursts    ctx, buffer, row, row end, frame end
responses         WR_OUTSTANDING (8)           error bit of each B response
jobs              4                            one per frame start, three at most in use
row commands      2                            row address and stride
rows in flight    MAX_READS                    bad bit, stride, entry count, last group
read data slice   2 beats                      ``rdata``, ``rresp`` and ``rlast`` of R beats
================= ============================ ===========================================

Writeback
---------

Beats from ``stn_tnr`` enter the input FIFO without a handshake.
``wr_in_free`` is WR_IN_DEPTH minus the FIFO level, taken from the level
register, so it never counts a slot that is still occupied. A beat pushed in the
current clock shows up one clock later, which ``tnr_credit`` already allows for.

The packer appends each beat at the current fill level of a 128 + 12P bit
accumulator and sends the low 128 bits once they are full. When a row's last
beat (``eol``) is in, the remainder goes out as a zero-padded word, so a row is
always S = ceil(12W / 128) words. The first beat of the next row is taken in the
same clock as the last word of the previous one, which keeps 4 pixels per clock
even for the narrowest rows.

The context fields (SEQ, the stride and the base of buffer SEQ[0]) are kept in
registers per context. A beat with ``sof`` loads them into the packer and row y
then starts at base + 16·S·y, kept as a running sum. Each word ends a burst when
it is the row's last word, the 16th word of the burst, or the last word before a
4 KB boundary. Its descriptor is queued with that word, so a descriptor in the
queue always has all its words in the W data FIFO.

The AW register is loaded from the descriptor queue when the response-info FIFO
has room. A burst counts against WR_OUTSTANDING from that load until its response
is handled, so at most 8 bursts await a B response. W words are sent only while
the count of accepted AW minus finished W bursts is above zero, so W never runs
ahead of its address. ``wlast`` comes from a beat counter and the burst-length
queue rather than from the data FIFO, which keeps that FIFO at 4,096 bits, the
largest array synthesis accepts in flops. ``bready`` is high outside reset and
every response is queued.

A response is handled when it reaches the head of its queue. ``wr_err`` pulses
for a response that is not OKAY, the row count of the burst's buffer advances
when the burst ends its row, and ``wr_frame_done`` pulses when it ends its
frame.

Buffer status
~~~~~~~~~~~~~

``wr_buf_seq`` of buffer SEQ[0] takes the frame's SEQ, and its row count is
cleared, when the frame's ``sof`` beat enters the input FIFO. The buffer is free
at that point. Frame n + 2 is granted only after frame n has closed, so every
write response of the buffer's previous frame has been handled.

Bad map
-------

The map holds 2 x MAX_HEIGHT bits in one ``stn_ram_sp`` with words of 256 rows,
addressed by {buffer, row / 256}. At MAX_HEIGHT = 4096 that is 32 words, which
lands in a single fakeram7_64x256 (1,517 µm² against 3,354 µm² for the
2048-word macro that 4-bit words would take). 8,192 flops alone would take
about 2,400 µm² before their read multiplexer, so we use wide words with
read-modify-write. A word never holds more than MAX_HEIGHT/2 rows, and up to
MAX_HEIGHT = 2048 the array stays in flops.

There are three requesters:

- the row flag, written when the packer takes the first beat of a row, held in a
  one-entry register that stalls the packer while it is full,
- a write error, which sets the row's bit when its response is handled,
- the ``stn_refrd`` query, held until ``wr_bad_ack``.

An update reads the word and writes it back in the next clock. That clock
always belongs to the write-back, so no access can slip between the read and
the write. The arbiter serves the row flag first, then an error, then the query.
A row's error can only arrive after its flag was requested, so the fixed order
never lets a flag overwrite an error. A pending error holds its response at the
head of the queue until it is granted, which keeps the row count from running
ahead of the map. The query answer comes one clock after its read, and no
second query is granted in that clock.

Fetch
-----

Jobs
~~~~

Each ``regs_frame_start`` makes a job for frame n that reads buffer n mod 2 as
the reference of frame n + 1. The context is read one clock after the start
pulse, so it does not matter whether the context register loads before or with
the pulse. W, H, SEQ, the base of buffer SEQ[0], the stride, the entry count and
the last pixel group are latched into the job. At most three jobs exist at once
(the job still being fetched for the open frame and one for each of the two
frames started after it).

A job carries the flush epoch it was made in. ``regs_flush`` toggles the epoch,
so any stale job is popped in the next clock without starting a row. The flush
also clears the started-row count and the row state.

Row start
~~~~~~~~~

Only the oldest job starts rows, one at a time. Row q starts when all of these
hold:

- ``wr_buf_seq`` of the job's buffer equals the job's SEQ and its
  ``wr_buf_rows`` is above q,
- rows started since the flush minus ``band_ref_released`` is below REF_ROWS,
- a later job exists, which means the target frame has started, or
  ``regs_spec_stop`` is low and q is below 2·RPROXY_ROWS (16 at R = 2),
- both row queues have room.

The limit on speculative rows comes from the band. Without a search running it
takes only RPROXY_ROWS reference pairs, so rows started past 2·RPROXY_ROWS
would wait in the fetch with ``rd_busy`` high. A reconfiguring frame waits for
``rd_busy`` low with no frame open, so such rows would stall it for good. With
the limit, every speculative row reaches the ring and ``rd_busy`` falls. Note
that a read error on one of these rows sets ERR_STATUS.READ_ERR before the
target frame starts.

A start raises ``rd_bad_req`` with the buffer and row. On ``wr_bad_ack`` the row
goes into the row-command queue and, with its bad bit, into the rows-in-flight
queue. The next row can start in the following clock, so the query of one row
overlaps the bursts of the previous one.

Bursts
~~~~~~

The splitter takes one row command at a time and cuts the row greedily. Every
burst is min(16, beats left in the row, beats left in the 4 KB page) long. It is
loaded into the AR register when fewer than MAX_READS bursts are open, counting
from that load until the burst's last R beat leaves the read data slice. That is
at least a clock after the beat was accepted at the port, so the port never sees
more than MAX_READS bursts open. Bursts of one row and of the next follow back to
back, one per clock, as long as the credit allows.

Read data slice
~~~~~~~~~~~~~~~

Every R input goes into a two-entry ``stn_fifo`` at the unit boundary, and the
unpack stage and the credit count take their beats from its head. A beat
reaches the unpack stage one clock after the port accepted it at the earliest.
We use the slice because the unpack stage shifts a beat into a 12E + 128 bit
accumulator, so a bit taken straight from the port would fan out to hundreds of
flops through the error and insert multiplexers.

``rready`` is the FIFO's ``in_ready``, decoded from its level register, and is
held low in reset, when the empty FIFO would otherwise show ready. Two entries
keep one beat per clock with a registered ``rready``, which falls only when the
unpack stage leaves a beat in the slice for a clock while the next one arrives.

Unpack
~~~~~~

The unpack stage keeps a 12E + 128 bit accumulator. A read beat is appended at
the fill level, with its data forced to zero when RRESP is not OKAY, and an entry
of E pixels leaves from the bottom when 12E bits are present. After the row's S
beats the last entry leaves even if it is short, with the pixel groups past W
masked to zero, and the padding bits of the last beat are dropped. That entry
carries ``rd_fill_eol`` and ``rd_fill_poison``, the OR of the row's bad bit and
any error beat of the row. ``rd_err`` pulses once per error beat.

The unpack stage refuses a beat only when the accumulator has no room for it,
which happens when ``band_fill_ready`` holds the entry register. At P = 2 an
entry is 96 bits, so the unpack itself takes at most 0.75 beats per clock, four
times the 0.19 beats per clock that 2 pixels per clock need.

``rd_busy`` is high while a query is open, while the rows-in-flight queue is not
empty, or while the last entry of a row waits in the entry register. A flush
therefore never cuts a row or an open burst, and it also waits for
``ref_busy`` (design specification, Start of frame) until the band and the
proxy builder have counted the last entry.

Ordering
--------

- A row is read only after every write response of that row. ``wr_buf_rows``
  advances when the row's last response is handled, and that happens in the
  clock the error bit, if any, is read for update. The bit is written one clock
  later. ``stn_refrd`` sees the new count one clock after the update and raises
  its query a clock after that, so the query reads the final bit.
- Frame n + 2 writes buffer n mod 2 only after frame n + 1 has read all of it.
  Frame n + 2's first output beat follows frame n + 1's last output row, which
  needed reference row H − 1 and so every row of job n. The job's rows are in
  the ring by then, and a job never reads past row H − 1.
- A speculative job, whose target frame has not started, stops taking rows when
  ``regs_spec_stop`` rises. Rows already started finish, ``rd_busy`` falls when
  the last of their entries has been taken, ``ref_busy`` falls when the band
  and the proxy builder have counted it, and the flush then drops the job.
- Jobs are served in order, and R data returns in order, so the rows in flight
  leave the unpack stage in the order the band counts them.

Throughput
----------

The writer needs 0.375 words per clock at 4 pixels per clock. The W channel
stalled at random 30% of the time still offers 0.7, and the 64-beat input FIFO
covers the gaps. With 8 bursts awaiting responses, 16-beat bursts cover a
response latency of about 340 clocks.

The fetch needs the same 0.375 beats per clock. With MAX_READS = 8 and 16-beat
bursts, 128 beats cover 340 clocks from a burst's AR load to its last beat
leaving the read data slice. At 300 clocks of memory latency that span is about
320 clocks (the AR register, the latency, 16 beats and the slice), so the
budget still holds. Bursts never cross a row end, so narrow rows give shorter
bursts and the latency covered by MAX_READS shrinks in proportion. A 64-pixel
row is a single 6-beat burst, for example.
