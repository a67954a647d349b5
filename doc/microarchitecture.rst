Microarchitecture
=================

This page describes how the units of Lhotse-ISAC talk to each other. The
ports and registers seen from outside are in the specification
(interface.rst). Types and widths named here are in ``rtl/lh_pkg.sv`` and the
wiring is in ``rtl/lh_isac.sv``. Every unit runs on ``i_clk`` and is reset by
the synchronous active-low ``i_rst_n``. A ``valid``/``ready`` pair follows the
AXI4-Stream rules: a transfer happens in a cycle where both are high, and
``valid`` never waits for ``ready``. A signal described as a pulse is high for
one cycle per event.

Units
-----

================  ===========================================================
Unit              Job
================  ===========================================================
``lh_ctrl``       APB registers, commit to the frame boundary, three frame
                  contexts with configuration snapshots, interrupts,
                  counters, clock-gate enables
``lh_ingest``     stream join, framer, symbol buffers, block peaks, drops
``lh_xform``      scheduler, shared FFT/IFFT engine with block floating point
``lh_refdiv``     reference buffer and pairing, divider, frequency buffer
``lh_ctdma``      corner-turn write side (range window, staging, tiles,
                  exponent tables) and read side (alignment, clutter mean)
``lh_doppler``    slow-time window, Doppler FFT, power, channel sum, float
``lh_mapx``       map rows and map header, channel map rows and channel map
                  header (``CHAN_EN``)
``lh_cfar``       detector and detection list (built with ``CFAR_EN``)
``lh_axi_mst``    one AXI4 master shared by the DMA clients
================  ===========================================================

Frame contexts
--------------

A frame start is decided at channel 0's port. The framer pulses
``o_port_start`` in the cycle ``T`` in which channel 0 accepts the beat that
holds the frame's first sample, if ``ENABLE`` is set and no abort or finished
run stops it, and registers ``i_time`` of that cycle as the frame's time stamp
(``o_frame_stamp``). The only thing that can still stop the start is an
``ABORT`` written in ``T``, which reaches the framer in ``T + 1``. It then
pulses ``o_port_cancel`` in ``T + 1`` and nothing of the frame is kept.

Control takes the start in ``T + 1`` unless it is cancelled there. The
contexts judge it on their state at the end of ``T``, so a context whose last
header was acknowledged in ``T`` is free for it. The frame gets the lowest free
context, the next sequence number, the snapshot of the configuration that
applies to it (``o_ctx_cfg[ctx]``) and its time stamp, and ``FRAMES_SKIPPED``
counts it if no context was free. For the base register rule the context
counts as live from ``T + 1`` (``o_live_next`` in ``T`` names it). Control then
holds the decision on ``o_ctx_free`` and ``o_ctx_next`` until the next start.

The framer works behind the skew FIFOs and the join, so the frame's first
sample reaches it two or more cycles after ``T``. It starts a frame there
exactly when a start was seen at the port, pulses ``o_frame_start`` and picks
up the context decision from ``o_ctx_free`` and ``o_ctx_next``. A skipped frame
gets the run frame number on ``o_skip_frame`` (``o_frame_skipped``, for the
reference store), its symbols are counted with ``o_sym_skipped`` as they pass,
and it has no snapshot and writes nothing. ``ENABLE`` cleared after ``T``
therefore lets the frame run to its end, and the framer stays in its run while
a start waits for its sample. ``o_next_flen`` is the frame length that the
next frame uses, taken from the configuration staged for it (see Registers
and commit below).

The framer pulses ``o_frame_end`` in the cycle channel 0 accepts the beat that
holds the frame's last sample, which may be before the other channels deliver
it. An abort after that cycle lets the frame finish on the samples already in
the block and only stops the next frame from starting, so control flags a
frame ``ABORTED`` only when the abort comes before its end.

An abort that reaches the framer two or more cycles after ``T`` (a ``CTRL``
write one cycle or more after it, since control registers the write) is held
back until the frame before has ended in the framer. Control flags the new
frame ``ABORTED`` at once, because the frame has its context from ``T + 1``.
If the frame is open by then the framer aborts it as any open frame. If its
first sample has not reached the framer yet, the framer aborts it without
opening it, with the context that control holds for it, so a channel that
stops after ``T`` cannot keep the abort waiting. Either way it pulses
``o_abort_late``, which control passes to the contexts as an abort that finds
the frame already flagged. The scheduler has already seen the written abort
and drops symbols from then on until the acknowledgement, which follows the
late abort entry.

A context is released when the last header of its frame has its B response
(``i_map_hdr_done`` and, with ``CFAR_EN``, ``i_list_hdr_done``). With
``CHAN_EN`` in the snapshot, the map export raises ``o_hdr_done`` only after
the channel map's final header has its response as well. Per-context
flags (aborted, AXI error, overflow) and the dropped-symbol count are kept
by control and read by the header writers through ``o_ctx_flags`` and
``o_ctx_dropped``.

Registers and commit
--------------------

``lh_ctrl_regs`` judges every APB access in its setup phase. The address is
decoded, the read data registered and every refusal decided there, so
``o_apb_pready`` and ``o_apb_pslverr`` come from flops. A register access
completes in its first access cycle and a write lands at the end of that
cycle. A table data access sends its request in the first access cycle and
raises ``PREADY`` in the cycle after the table has answered, which can be
many cycles later.

A flag marks a transfer as open from its setup phase to its ``PREADY``, and
reset clears it. An access phase that finds no transfer open is taken as a
setup phase. This happens when the master was not reset with the block and
holds a transfer whose setup phase fell in reset, or whose access phase was
cut by reset. The transfer starts again with the address, data and direction
the master holds, and a register access completes in the second cycle after
reset. Reset masks ``PREADY``, so a write cut by reset lands only after it.
For example, an ``ID`` read set up in the last reset cycle, with ``PENABLE``
high from the next cycle on, gets ``PREADY`` and the ID in the cycle after
that.

Configuration writes go to the shadow copy. A commit is judged at the frame
start that the framer sees at channel 0's port, the cycle ``T`` of the
specification in which an abort is judged too. If ``COMMIT`` is pending at
``o_port_start``, control copies the shadow into a staged copy and clears
``COMMIT``. A ``COMMIT`` written in ``T`` lands at the end of that cycle and
stays pending for the next frame. In ``T + 1`` the start is either taken, and
the context takes the staged copy as its snapshot while the staged copy
becomes the committed copy, or cancelled, and the staged commit is pending
again together with any shadow writes made in ``T``. Reads in ``T + 1`` already
see a cancelled commit as pending, so ``COMMIT`` never reads 0 for a commit
that a cancelled start took. Shadow writes and a ``COMMIT`` from ``T`` on are
left for the next commit. The table bank rule uses the same copies: the
framer's term names the banks of the staged copy while one is staged and
those of the committed copy otherwise.

For example, with ``RANGE_START`` 20 committed and 7 written to the shadow, a
``CTRL`` write of ``COMMIT`` whose access cycle is ``T - 1`` gives the frame
starting at ``T`` the value 7. With the access cycle in ``T`` or ``T + 1``
that frame keeps 20 and the next frame takes 7, however long the first sample
waits in the skew FIFOs.

Symbols from the framer to the engine
-------------------------------------

Each channel has two symbol banks. All four channels are framed together, so
one bank index covers the four channels of a symbol. When the last useful
sample of a symbol has been written, the framer offers ``o_sym_info`` with
``o_sym_valid``. The tag carries the context, the run frame number (frames
counted from the first frame after ENABLE and a marker, skipped frames
included), the symbol index, ``last`` for the final symbol of the frame, and
the normalisation shift of each channel: the left shift that puts the block's
largest I or Q component at half scale of an 18-bit word (bit 16 set).

A symbol that finds both banks full, or is cut short by an abort, is offered
with ``token`` set and no bank. After an abort the framer offers one more
entry with ``abort`` and ``last`` set, which is not a symbol and ends the
frame for every later unit. Entries are offered in symbol order, and the
framer keeps what it cannot offer yet, so nothing is lost while
``i_sym_ready`` is low.

Every abort is answered by the framer with ``o_abort_ack``, whatever state it
is in. The pulse is given in a cycle where ``i_sym_ready`` is high and no
entry is offered, and only after every entry announced before the abort has
been taken, the abort entry of an open frame included. From the abort until
the acknowledgement the scheduler turns every symbol it takes into a token and
releases its bank, and it finishes a symbol whose FFT has already started.
The acknowledgement travels the framer's event delay line beside the abort's
own event and then counts down the records stored ahead of it, so nothing
queued behind it can pass it. An abort that arrives before the previous one
is acknowledged moves the acknowledgement behind everything queued by then,
and one acknowledgement covers both.

Drops are counted by the framer where they are decided, on ``o_sym_dropped``
with the frame's context on ``o_sym_dropped_ctx``. Control adds each pulse to
``SYM_DROPPED``, to the context's dropped-symbol count and to the
``SYM_DROPPED`` interrupt. The framer decides a drop in three places:

* A symbol that finds both banks full is dropped at its first useful sample.
* An abort (a written one, or one the framer held back until a frame start)
  drops every bank whose symbol the scheduler has not started to read,
  including the symbol being written.
* A bank that the scheduler gives back without having read it held a symbol
  whose reference was lost, and is dropped on its release.

The framer keeps the context of each bank and two flags, read and counted,
so a bank is counted once, whether an abort finds it or the scheduler gives
it back. The scheduler never starts a symbol between an abort and its
acknowledgement, so a bank that an abort found unread is never read
afterwards. Drops wait in a small count per context and leave one a cycle,
lowest context first. Two banks and at most one first useful sample in a few
cycles keep no more than four drops waiting, so each reaches control within
four cycles of its decision, long before the frame's last header is written.
For example, while symbol 0 of a frame waits for a late reference in one bank
and symbol 1 in the other, symbols 2, 3 and so on are each counted in the
cycle after their first useful sample, although their tokens reach the corner
turn only after the reference has come. The symbols of a skipped frame are
counted on ``o_sym_skipped`` instead.

The framer raises ``o_busy`` while any entry is on its way to
``o_sym_valid``, in the event delay line, in the record store or offered, and
while a drop waits to be counted. The reference divider keeps storing while
the framer runs or is busy or the engine is busy, so the reference of the last
symbol of a run is kept in the cycles after the framer has gone idle and
before that symbol is offered.

Control also uses the abort to start a new run cleanly. The reference divider
empties its store and numbers reference frames from 0 when the enable rises,
so no symbol of the previous run may ask for a reference after that. Control
keeps a flag that is set while the framer runs and cleared by any abort or
when the block is idle (the condition of ``STATUS.IDLE``). A rising
``CTRL.ENABLE`` with the flag set is held back until the framer is idle, and
then control pulses ``o_abort`` itself and raises ``o_enable`` in the next
cycle. It does not wait for ``o_abort_ack``, because from the abort on the
scheduler turns every symbol announced ahead of the acknowledgement into a
token and no longer asks for references, as it does when software writes
``ABORT`` and then ``ENABLE`` at once. A write that clears ``CTRL.ENABLE``
before the framer stops cancels the abort, and a written ``ABORT`` replaces
it.

The engine reads a bank through ``i_sb_rd_*``: for read beat ``t`` of channel
``c`` the four lanes return samples ``t``, ``t+256``, ``t+512`` and ``t+768``
of the symbol, ``SB_RD_LAT`` cycles after the request. ``i_bank_release``
frees a bank for the framer once all four channels have been read.

Reference pairing
-----------------

The scheduler names the symbol it wants next with ``o_need_valid``,
``o_need_frame`` and ``o_need_sym``. The reference divider answers with
``o_ref_ready`` when that reference symbol is stored complete, or with
``o_ref_lost`` when it can no longer arrive (the reference side has moved past
it, or its packet was discarded). References older than the need are
discarded by the divider. ``i_ref_take`` is pulsed when the scheduler starts
the first FFT with that reference, in a cycle where ``o_ref_ready`` is high
for the need. The divider then uses it for the next four
FFT blocks out of the engine (channels 0 to 3 in order) and frees the slot
after the fourth. A symbol whose reference is lost passes on as a token.

Reference frames are numbered from the first TUSER after ENABLE rises, in the
same way as received frames, so frame ``f`` symbol ``k`` of the reference
pairs with frame ``f`` symbol ``k`` of the receive side. The divider keeps the
numbers of skipped received frames (from ``o_skip_frame``) and drops their
reference packets as they arrive, after checking them, so the mapper is not
held by a frame nobody will use. Slots a frame filled before it was skipped
are freed when they reach the head of the store.

The shared engine
-----------------

The engine takes one block of 256 beats of four samples at a time. Within a
block the beats are contiguous in enabled cycles. Between blocks, cycles
without input are allowed and flush the pipeline. Input beat ``t`` holds
samples ``t``, ``t+256``, ``t+512`` and ``t+768`` on lanes 0 to 3. Output beat
with row ``r`` holds bins ``4r``, ``4r+1``, ``4r+2`` and ``4r+3`` on lanes 0 to
3. The rows of a block come out in the engine's own order, so consumers
always write by row. ``o_eng_first`` and ``o_eng_last`` mark the first and
last beat of a block, and ``o_eng_tag`` carries context, symbol, channel,
direction, the frame's last-symbol flag and the block exponent. A value
``v`` on the engine output stands for ``v * 2**exp`` in units of the input
sample.

FFT blocks go to the divider and IFFT blocks to the corner turn. Both take a
beat in every cycle ``o_eng_valid`` is high and never push back. Tokens reach
the corner turn on ``o_tok_valid`` with their symbol tag. Before a token
passes the scheduler, and after the last symbol of a frame, the engine is
flushed so that every IFFT block of earlier symbols has left it, which keeps
tokens and blocks in symbol order at the corner turn.

The scheduler runs FFT channel 0 to 3 and then IFFT channel 0 to 3 for each
symbol. It starts the FFTs when the symbol is in its bank, its reference is
ready and the frequency buffer is free, and the IFFTs when the corner turn
has a free staging group for the symbol. Staging is counted in credits: two
groups at reset, one taken when the first symbol of a group (``sym % 8 ==
0``, processed or token) passes, and one returned on each ``o_stage_credit``
pulse.

Each delay-feedback stage keeps its feedback beats in a delay line
(``lh_fft_delay``) that every edge of the engine's clock moves by one beat.
Lines of 32 beats and more keep two beats per row of a single-port RAM. The
beats of an even and an odd slot are written together as one row on the next
even beat, and every odd beat reads the row that leaves next, so the RAM sees
one access a cycle and each access has a stage of its own. The row's first
beat leaves from the RAM output in the cycle after the read. The second beat
is needed a cycle later, after the write of the next pair, so it is loaded
into a register of the line in the cycle after the read and leaves from
there. Shorter lines are flop arrays written in place.

Frequency buffer
----------------

The divider writes each FFT block, divided and windowed, into the frequency
buffer of its channel and records the block's largest I or Q component.
``o_fb_full[c]`` rises when channel ``c`` holds a complete block.
``o_fb_shift[c]`` is the left shift that puts its largest component at half
scale and ``o_fb_exp[c]`` its exponent before that shift. ``o_fb_blank[c]``
is set when the symbol had no unmasked subcarrier, and the scheduler copies it
into the ``blank`` bit of the IFFT block's tag. The corner turn writes an
invalid exponent entry for a blank symbol but counts it as done, so it reads
as zero and stays out of the clutter mean. The scheduler reads
it through ``i_fb_rd_*`` in engine input order (lanes ``t``, ``t+256``,
``t+512``, ``t+768``, ``FB_RD_LAT`` cycles after the request) and frees it
with ``i_fb_release``.

Corner turn and back end
------------------------

The corner turn keeps the 256 range bins of each IFFT block, stages eight
symbols per group, writes tiles, and reports every processed symbol on
``o_sym_done``. A token still passes in symbol order, because it leaves its
staging slot empty and writes an invalid exponent entry, but it is not
counted here. When every tile of a frame has its B
response, it offers a frame record (``lh_be_frame_t``) to the Doppler engine
and then streams that frame's samples, bin by bin and channel by channel,
``M`` samples each, aligned to the frame exponent and with the clutter mean
removed when enabled. A frame that ends with ``headers_only`` set (abort or a
failed tile write) is offered as a record with no samples.

The Doppler engine passes each frame record on to the map export (and the
detector) before the frame's cells, and emits the cells of each range bin in
natural Doppler order. Cells and records go to every writer at once and move
when all of them are ready.

Channel map
-----------

With ``CHAN_EN`` in a frame's snapshot, the Doppler engine also offers every
FFT output on ``o_chan_valid``/``o_chan_data``/``o_chan_tag``, before the
magnitude. A value is the raw 30-bit I and Q of the FFT (``lh_chan_value_t``),
worth ``2**(frame_exp - 2)`` per unit, with its context, bin, channel and the
output slot. Rows leave bin by bin and channel by channel, and within a row
the slot is the FFT's own output order, so Doppler bin ``d`` is at slot
``bitrev(d)`` over ``log2(M)`` bits. The values go through an eight-entry
queue. Because the FFT pipeline only moves on an advance decided a cycle
ahead, the engine allows an advance only while the queue holds fewer entries
than its depth less the advance of the current cycle, so a slow channel map
stalls the whole engine and nothing is lost. The queue and its stall are
built only with ``MAP_EXPORT_EN``.

The map export converts each value to a 32-bit cell in ``lh_mapx_cell``, a
four-stage pipeline with no stall. Stage one compares both parts with the
limits of each of the 31 possible shifts (right by 19 down to left by 11) and
keeps the shifts that fit, stage two takes the smallest one and applies the
clamp at ``E = -128``, stage three shifts both parts keeping a guard and a
sticky bit, and stage four rounds to nearest even. The limits already allow
for a rounding that would reach 2048, so the first fitting shift is the
final one and no second pass is needed. An all-zero value gets ``E = -128``.

Cells are written into one of two reorder buffers, each a row of ``M_MAX``
cells. The two buffers share four lane RAMs, each an ``lh_ram_tp`` of 256 x 32
with one write port and one read port, and the buffer is the top address bit.
Cell ``d`` of buffer ``b`` goes to lane ``d mod 4`` at address
``b * 128 + d / 4``, so the unit writes one cell per clock in the FFT's order
into one buffer while a row burst reads a whole beat of four cells in natural
order per clock from the other. The first value of a row claims a buffer, and
the export takes no value of a new row while both buffers are claimed, so the
conversion pipeline never has to stop. A buffer is claimed until its row
burst has read its last beat. A burst reads only a full buffer and a cell is
written only into a buffer that is not full, so a write and a read in the
same clock always go to different buffers.

In synthesis each lane RAM is one ``fakeregfile_128x64``, the largest of the
platform's 1R1W register file macros, so the export has four of them. Two
consecutive cells of a lane share a 64-bit macro word, with address bit 0
choosing the half, and the write mask writes only that half. That bit drives
all 64 mask pins of its macro, half of them through an inverter, so every lane
takes it from a register of its own. The four copies travel with the cell
through ``lh_mapx_cell`` as tag bits, and each is set only for a cell of that
lane, because synthesis would otherwise merge them into one register driving
256 pins, which is about 2.5 ns too slow before placement. We pack along the
address rather than putting the two buffers side by side in a word,
because then a write and a read at the same row position would meet in one
macro word, and the Liberty model does not say what such a read returns. As
packed, a write and a read in one clock are a buffer apart and so always in
different words, which ``lh_mapx`` asserts. Two unpacked macros per lane
would also work but take eight macros and twice the area. ``lh_ram_tp``
chooses the shape and the packing itself, like ``lh_ram_sp``, and both its
behavioural array and the macro model return inverted data for a read that
meets a write to its macro word, so a user that breaks the rule fails in
simulation with or without the macros.

The two maps share the unit's single burst job, its beat FIFO and AXI ID 2.
At a frame start the unit writes the map's opening header and then the
channel map's, waits for both responses, then writes rows of either map as
their banks fill (a full map bank goes first), and after the last row
response of both writes the two final headers. A channel map row of ``M``
cells is ``M / 4`` beats, aligned to its own size, so it never crosses
4 KB. At the peak the Doppler engine gives one value per clock, which is 0.25
beat per clock for the channel map and 0.0625 for the map, and a row burst
takes ``M / 4`` clocks plus a few of overhead against ``M`` clocks to fill the
next row, so the two buffers keep up whenever the memory takes a beat per
clock. The unit tests measured 1,048,576 values of a
512-symbol frame pair taken in 1,049,468 clocks with a fast memory
(``make run-mapx_chan_m512``), and the same on the register file models
(``make run-mapx_chan_m512_macros``).

Detector
--------

``lh_cfar`` takes one frame at a time. A frame record starts the list writer
(``lh_cfar_list``, on the free clock) and, unless the frame has headers only,
the decision pipeline (``lh_cfar_core``, on the detector's gated clock). The
core keeps the binary32 cells of the last rows in fourteen 512 x 32
single-port row RAMs. One RAM takes the incoming row while the others are
read in parallel at one Doppler address per clock, so a row ``n`` is decided
in one pass of ``M + 25`` clocks once row ``n + 6`` is in, and the last six
rows after the frame's last cell.

A pass streams the row under test from 12 cells before Doppler 0 (wrapping to
``M - 12``) to 12 cells after ``M - 1`` into a 25-cell window, together with
the same Doppler column of the rows around it. ``lh_cfar_fix`` turns each cell
into its integer form on the way in. The range sum is an adder tree over the
selected training rows, with a side outside the map replaced by the other
side. The Doppler statistic is either an adder tree over the training taps or
the ``K``-th smallest tap, which ``lh_cfar_rank`` finds with a two-stage rank
count: every tap counts the taps below it (equal taps with a lower index
count as below), and the tap whose rank is ``K - 1`` is selected.
``lh_cfar_thresh`` makes the exact ``256 x X > ALPHA x S`` comparisons in
four stages, and the peak test compares the cell with its eight neighbours
from the window and the adjacent rows.

Detections leave the core in raster order through a short FIFO. The list
writer counts them, writes the first ``DET_CAP`` as entries in bursts that end
on a 256-byte line (so none crosses 4 KB), flushes a short burst when the
frame's detections end or the cap is reached, and converts the two sums to
binary32 with the shared float converter ``lh_float``, the one the Doppler
engine uses for map cells. Every handshake with the
core is qualified by the core's clock enable, so a transfer is seen by both
sides or by neither. The core raises ``o_pending`` while it has work that
needs clock edges without new input, and the unit's gate request is that, or
a cell, a start or a detection to take, decided a cycle ahead.

Master port clients
-------------------

A write client raises ``o_wr_req_valid`` with address and length only when
all beats of the burst are ready, and then presents the beats on
``o_w_valid``/``o_w_data``/``o_w_last`` without gaps. The port grants whole
bursts and sends the W beats of bursts in the order of their grants. Every
B response goes back to the client that issued the burst on ``i_b_valid``
with ``i_b_resp``, and clients always accept it. The read client issues
requests the same way and receives its beats on ``i_r_valid`` whenever they
arrive, so it must have room for every beat it has asked for. No request
crosses a 4 KB boundary.

Clock gates
-----------

The shared engine, the Doppler engine and the detector contain their own
``lh_clock_gate``. Each raises ``o_gate_req`` in the cycles in which its gated
logic must see a clock edge at the end of the cycle, and control returns
``i_gate_en``, which is the request or the debug override. Every request comes
straight from a flop, decided a cycle ahead, so the path to the ICG enable
pin is one flop and the OR in control. The Doppler engine needs its
accumulator's stall of the next cycle for this, which the accumulator
provides as ``o_stall_next``. Logic on the gated clock is reset while the gate
is forced open by reset.

RAMs
----

Every RAM but one is an ``lh_ram_sp``, a single-port array with one access
per clock. With ``LH_ASAP7_MACROS`` defined, as in synthesis, an array over
4,096 bits is tiled from the platform's fakeram macros. Otherwise it is a
behavioural array. The channel map's reorder buffers need a write and a read
in every clock, so they are ``lh_ram_tp`` arrays, which map to the
register-file macros in the same way (Map export).

Read data is valid in the cycle after the read, and only in that cycle. The
next edge of the RAM's clock may change it, whether that edge writes, reads
or finds ``i_ce`` low. A user that needs the word for longer loads it into a
register of its own in the cycle it is valid. The platform's macro models
return the old word of the written address on a write and X on an edge with
the enable low, and the wrapper lowers the enable of every macro outside the
addressed row, so not even an idle cycle keeps the word. A real macro may or
may not hold it. A RAM on a gated clock sees no edge while its gate is
closed, but the gate also opens for the debug override, test mode and reset,
so a gated clock does not keep the word either.

The users that keep a word beyond its cycle are listed below.

==========================  ==================================================
User                        Word kept
==========================  ==================================================
``lh_fft_delay``            second beat of the row read, needed after the
                            write that follows the read
``lh_doppler_delay``        slot prefetched from the other bank, needed at
                            the next advance (lines of 128 slots and more)
``lh_doppler_acc``          accumulator word read on the even slot, needed at
                            the next advance
``lh_doppler``              window word, which a table access may replace
                            before the next advance
==========================  ==================================================

Simulation enforces the rule. Outside synthesis the behavioural array inverts
its read data on the first edge after a read that does not read again, and
the macro models in ``dv/models`` do the same, so a user that relies on the
word for longer fails its tests. The ``ram_macros`` and
``xform_engine_macros`` tests run the wrapper on the macro models.

Number formats
--------------

Every rounding step in the datapath rounds to nearest with ties to even
(convergent rounding), and saturates only where this page says so. An
exponent ``e`` attached to a block means that a stored integer ``v`` stands
for ``v * 2**e``.

==============================  ===============================================
Boundary                        Format
==============================  ===============================================
receive samples                 16-bit I and Q, exponent 0
engine input                    18-bit I and Q, block shifted left by its
                                normalisation shift ``s`` so that the largest
                                component ``p`` satisfies ``2**15 < p << s <=
                                2**16`` (``s = 0`` for an all-zero block),
                                exponent ``-s`` plus the block's own exponent
engine stages                   each radix-2 stage computes ``(a + b) / 2`` and
                                ``(a - b) / 2`` with rounding, so ten stages add
                                ten to the exponent; twiddles are 18-bit
                                signed with 16 fraction bits (1.0 is 65536),
                                products rounded back to 18 bits
engine output                   18-bit I and Q, no normalisation by N: the
                                forward transform is ``sum x[n] e^(-j2pi kn/N)``
                                and the inverse ``sum X[k] e^(+j2pi kn/N)``
frequency buffer                18-bit I and Q with ``o_fb_exp``
corner-turn samples             16-bit I and Q, rounded from 18 bits with
                                saturation, exponent of the block plus 2
Doppler input                   20-bit I and Q with two fraction bits, all
                                samples of a frame at the frame exponent (the
                                largest valid exponent of the frame), the
                                clutter mean subtracted to a quarter LSB
Doppler window output           20-bit I and Q with two fraction bits (a
                                quarter of an input LSB), exact when the
                                window is disabled
Doppler FFT stages              each butterfly grows the word by one bit and
                                nothing is scaled, so nine stages take the
                                21-bit entry to a 30-bit output that cannot
                                overflow. Twiddles are those of the engine,
                                and products are rounded to the stage width
Doppler power and channel sum   exact unsigned sum of ``I**2 + Q**2`` over the
                                four channels, 62 bits, worth
                                ``2**(2 * frame_exp - 4)`` per unit
map cells                       IEEE-754 binary32, round to nearest even
==============================  ===============================================

The divider multiplies each bin by ``conj(L) * R(|L|**2) * G * W``. ``R`` is
exactly ``1 / |L|**2`` to the precision of its table for every level pair
the rule allows. ``G`` is the scale register of the subcarrier's code, an
unsigned 6.10 number. ``W`` is the coefficient divided by 65536, or exactly
1.0 when coefficients are disabled. The slow-time window is the window word
divided by 65536, or exactly 1.0 when disabled.

A map cell is therefore, to the precision of the datapath,
``sum over c of |sum over m of w(m) (r[c][m](n) - mean) e^(-j2pi md/M)|**2``
where ``r[c][m](n)`` is the inverse transform above applied to the divided
bins of symbol ``m`` and channel ``c``, ``n`` is ``RANGE_START`` plus the row
index, the mean is over the processed symbols of the frame (clutter removal
on) or zero, and a dropped or blank symbol contributes zero.
