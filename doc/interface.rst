Lhotse-ISAC interface specification
===================================

Lhotse-ISAC turns the four receive streams of a 28 GHz small cell into one
range-Doppler power map per sensing frame, using the cell's own downlink as
the radar waveform. Each received OFDM symbol is demodulated with a 1024-point
FFT, every subcarrier is divided by the symbol that was sent, and an IFFT over
the subcarriers gives a range profile. After a corner turn through system
memory, an FFT over the symbols of the frame gives Doppler. The method is the
symbol-domain estimation of the reference thesis (Implementation of an
OFDM-based ISAC System on RF SoC using PYNQ Platform, section 2.2.2).

This page is what a user or a testbench sees of the block: ports, stream
formats, framing, registers, memory layouts, and what happens when requests
meet. The internal split into units is described in microarchitecture.rst.

Everything runs on one clock, ``i_clk``, at 307.2 MHz, which is 2.5 clocks per
sample of a 122.88 MS/s channel. Numerology 3 is assumed throughout: 1024
subcarriers at 120 kHz, a cyclic prefix of 72 samples, and 136 samples for the
first symbol of each half-subframe.

Parameters
----------

=================  =======  ===================================================
Parameter          Default  Meaning
=================  =======  ===================================================
``CFAR_EN``        1        build the CFAR detector and the detection list
``MAP_EXPORT_EN``  1        build the map export
=================  =======  ===================================================

At least one of the two must be 1. A build without the map export writes only
detection lists, and a build without the detector writes only maps.

Ports
-----

All ports are synchronous to ``i_clk``. Multi-channel stream ports are packed
arrays indexed by channel.

=====================  =====  =========  =========================================
Port                   Width  Direction  Description
=====================  =====  =========  =========================================
``i_clk``              1      in         clock, 307.2 MHz
``i_rst_n``            1      in         synchronous reset, active low
``i_test_en``          1      in         forces every clock gate open (scan)
``i_rx_tvalid``        4      in         receive stream valid, one per channel
``i_rx_tdata``         4x64   in         two samples per beat per channel
``o_rx_tready``        4      out        receive stream ready
``i_tx_marker``        1      in         transmit-timing marker, one-cycle pulse
``i_time``             64     in         time base, a free-running count shared by
                                         every block of the chip
``i_ref_tvalid``       1      in         reference stream valid
``o_ref_tready``       1      out        reference stream ready
``i_ref_tdata``        32     in         two reference subcarriers per beat
``i_ref_tlast``        1      in         last beat of a reference symbol
``i_ref_tuser``        1      in         first beat of a reference frame
``o_axi_aw*``                 out/in     write address: ``awvalid``, ``awready``
                                         (in), ``awid`` (2), ``awaddr`` (40),
                                         ``awlen`` (8), ``awsize`` (3),
                                         ``awburst`` (2)
``o_axi_w*``                  out/in     write data: ``wvalid``, ``wready`` (in),
                                         ``wdata`` (128), ``wstrb`` (16),
                                         ``wlast``
``i_axi_b*``                  in/out     write response: ``bvalid``, ``bready``
                                         (out), ``bid`` (2), ``bresp`` (2)
``o_axi_ar*``                 out/in     read address, as for writes
``i_axi_r*``                  in/out     read data: ``rvalid``, ``rready``
                                         (out), ``rid`` (2), ``rdata`` (128),
                                         ``rresp`` (2), ``rlast``
``i_apb_psel``         1      in         APB4 select
``i_apb_penable``      1      in         APB4 enable
``i_apb_pwrite``       1      in         APB4 write
``i_apb_paddr``        12     in         APB4 byte address
``i_apb_pwdata``       32     in         APB4 write data
``i_apb_pstrb``        4      in         APB4 write strobes
``i_apb_pprot``        3      in         APB4 protection, ignored
``o_apb_prdata``       32     out        APB4 read data
``o_apb_pready``       1      out        APB4 ready
``o_apb_pslverr``      1      out        APB4 error
``o_irq``              1      out        interrupt, level, active high
=====================  =====  =========  =========================================

The AXI4 port is a master with 128-bit data and 40-bit addresses. It issues
only INCR bursts of 16-byte beats (``awsize`` = ``arsize`` = 4) with every
strobe set, and never a burst that crosses a 4 KB boundary. Each DMA client
has its own ID:

====  ===============================
ID    Client
====  ===============================
0     corner-turn tile writer
1     corner-turn tile reader
2     map export (power map and channel map)
3     detection list
====  ===============================

Responses of different IDs may return in any order. Every burst the block
issues is completed (all W beats are sent, every B and R is accepted), even
after an error response.

Receive streams
---------------

Each channel is an AXI4-Stream of 64 bits carrying two complex samples per
beat. Bits [31:0] hold the earlier sample and bits [63:32] the later one. In
each sample, I is in the low 16 bits and Q in the high 16 bits, both two's
complement. At the full rate a channel carries 61.44 M beats per second, one
beat every 5 clocks on average.

The digital front end cannot be held, so the block accepts every beat while it
is out of reset. A channel may be up to 7 beats ahead of the slowest channel,
offering its beat n + 7 in the cycle of that channel's beat n or later,
without ``o_rx_tready`` dropping. At 8 beats ahead it drops for a cycle.
``o_rx_tready`` also drops when beats come faster than the block takes them. The block takes one beat
of every channel each two clocks, 2.5 times the full rate, so a front end that
delivers a backlog at one beat a clock sees ``o_rx_tready`` low on every
channel about half the time until the skew FIFOs drain. Beats that arrive
outside a frame are accepted and dropped. The four channels
are joined beat by beat: beat ``n`` of every channel belongs to the same
sampling instant.

Framing
-------

The framer is idle after reset. It leaves idle when ``CTRL.ENABLE`` is set and
a marker pulse arrives on ``i_tx_marker``. The marker position is defined by
channel 0: the first beat accepted on channel 0 in or after the marker cycle is
the marker beat, and the first sample of the first frame is sample
``MARKER_OFFSET`` counted from the first sample of the marker beat (offset 0 is
the marker beat's earlier sample). The offset has sample resolution, so a
symbol boundary can fall in the middle of a beat. Markers that arrive while the
framer runs are ignored.

From the first sample on, symbols follow each other with no gap. Symbol ``s``
(counted from 0 at the marker, across frame boundaries) has a cyclic prefix
of ``CP_TABLE[s mod CP_COUNT]`` samples, which is discarded, followed by 1024
useful samples. With the reset table, symbols 0, 56, 112, ... have a 136-sample
prefix and every other symbol 72 samples, so a symbol lasts 1160 or 1096
samples (2900 or 2740 clocks). The table index runs on across frames because no
frame length is a multiple of 56.

Frames of ``M`` symbols (128, 256 or 512, from ``FRAME_CFG.FLEN``) follow each
other with no gap while ``ENABLE`` stays set. A frame starts with the first
sample of its first symbol's prefix.

Each frame takes a time stamp: the value of ``i_time`` in the cycle in which
channel 0 accepts the beat that holds the frame's first sample. The time stamp
is written into every header of the frame (map, channel map and list). Blocks
that share the time base and the marker stamp the same frame with the same
value, whatever their sequence numbers, so a user that combines the maps of
several blocks compares time stamps, not sequence numbers.

``ENABLE`` is judged in the cycle ``T`` in which a frame starts at channel 0's
port (Abort, errors and reset). A frame starts only if ``ENABLE`` is set in
``T``, and a ``CTRL`` write acts after its access cycle. A write that clears
``ENABLE`` with its access cycle in ``T - 1`` or earlier therefore ends the run
with the frame before, and one with its access cycle in ``T`` or later lets the
frame start and complete. Either way the framer returns to idle after the last
sample of the last frame that started, and waits for ``ENABLE`` and a marker
again. ``MARKER_OFFSET``, ``CP_COUNT`` and the CP table are taken when the
framer leaves idle and cannot be written while it runs.

Frame contexts
~~~~~~~~~~~~~~

The block keeps three frame contexts. At each frame start the frame takes a
free context together with a snapshot of the committed configuration, and every
later step of that frame uses its snapshot, even while the next frame runs
under new settings. Both are decided at channel 0's port. A context is free for
a frame that starts in ``T`` when its release has taken effect by the end of
``T``. The frame takes it, its sequence number and its snapshot at the end of
cycle ``T + 1``, once an ``ABORT`` can no longer cancel the start, so
``STATUS.CTX_LIVE`` and ``FRAME_SEQ`` show the frame from ``T + 2``. For the
refusal of base address writes the context counts as live from ``T + 1``. The
context is released when the frame's last header has been acknowledged by
memory: the map header, with ``CHAN_EN`` in the frame's snapshot also the
channel map header, and with ``CFAR_EN`` also the list header. If no context is
free at a frame start, the whole frame is skipped: its symbols are counted in
``SYM_FRAMED`` and ``SYM_DROPPED`` as they pass, ``FRAMES_SKIPPED`` counts the
frame, and nothing of it is written.

Every frame start, skipped or not, takes the next frame sequence number (0
after reset, then 1, 2, ...). Software sees a skipped frame as a gap in the
sequence numbers of the headers. ``FRAME_SEQ`` reads the number of the last
frame started.

Symbols and drops
~~~~~~~~~~~~~~~~~

A symbol of a frame with a context is framed when its first useful sample is
accepted, and ``SYM_FRAMED`` counts it then. Each framed symbol ends in exactly
one of two ways:

* processed: its four channels are transformed, divided and written to the
  corner-turn region, and ``SYM_DONE`` counts it;
* dropped: ``SYM_DROPPED`` counts it, its samples are treated as zero in the
  map, and the frame header counts it.

A symbol is dropped when both symbol buffers of the block are full at its first
useful sample (the engine is behind), when its reference symbol can no longer
arrive, or when an abort cuts it off before its transforms start. When the block
is idle, ``SYM_FRAMED = SYM_DONE + SYM_DROPPED``.

A drop is counted in ``SYM_DROPPED`` and in its frame's dropped-symbol count,
and raises the ``SYM_DROPPED`` interrupt, within six cycles of the event that
decides it, even while earlier symbols still wait for their references. That
event is the symbol's first useful sample for a symbol that finds both
buffers full, the abort for an abort, and for a symbol whose reference can no
longer arrive the cycle the transforms reach that symbol.

The framer works on the joined beats behind the skew FIFOs, so with skewed
streams a sample counts as accepted, for framing and for a full-buffer drop,
once the last of the four channels has delivered its beat. The frame start
itself is judged at channel 0's port instead (Abort, errors and reset): the
time stamp, ``ENABLE``, ``ABORT``, ``COMMIT`` and the free context.

A channel of a processed symbol is blank when all its divided subcarriers are
zero. This is always the case when the reference has no unmasked subcarrier,
where a subcarrier is masked by zero power, a level error, a scale register of
0, or (with ``COEF_EN``) a coefficient of 0. The symbol is counted as done, but
a blank channel is treated like a dropped symbol in the map: it contributes
zero and is left out of that channel's clutter mean and of the frame exponent,
because a symbol without transmitted power carries no information about the
scene.

Reference stream
----------------

The modulation mapper sends the transmitted symbols as amplitude levels, one
stream for all channels. Each beat holds two subcarriers in FFT bin order:
bin ``2b`` in bits [15:0] and bin ``2b + 1`` in bits [31:16]. A symbol is 512
beats, with ``TLAST`` on the 512th. ``TUSER`` is set on the first beat of the
first symbol of a frame.

=======  =====  ==============================================================
Bits     Field  Meaning
=======  =====  ==============================================================
[5:0]    I      signed I level
[11:6]   Q      signed Q level
[15:12]  code   scale code, selects ``SCALE[code]``
=======  =====  ==============================================================

A subcarrier with code 0, or with both levels 0, has zero power and is masked.
Otherwise both levels must be odd integers from -31 to 31, which covers QPSK
up to 1024-QAM. Any other level is a reference error: that subcarrier is
masked, and the symbol counts once in ``REF_ERRORS``. A packet ends with
``TLAST`` or with its 512th beat, whichever comes first, and each packet is
one reference symbol. A packet that ends early on ``TLAST``, or whose 512th
beat has no ``TLAST``, is a reference error: it is discarded and counted once
in ``REF_ERRORS``, and the received symbol it belonged to is dropped. The
beat after a 512th beat without ``TLAST`` starts the next packet, so one
missing ``TLAST`` costs one symbol and the symbols after it stay paired. A
``TUSER`` in the middle of a packet cuts that packet short (a reference error)
and starts the new frame with its beat.

The scale code is needed because a bare level does not identify the
constellation: level (1, 1) is a QPSK point at 1/sqrt(2) and an inner 256-QAM
point at 1/sqrt(170), and a slot mixes them (DMRS beside data).

Pairing with received frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block stores up to four reference symbols and holds ``o_ref_tready`` low
when they are full. Reference frames are numbered like received frames. When
``ENABLE`` rises the store is emptied, and the first reference frame whose
``TUSER`` arrives afterwards is frame 0, which pairs with the first received
frame after the marker. Later frames pair in order (skipped received frames
included), and within a frame reference symbol ``k`` belongs to received
symbol ``k``. The mapper may run ahead of the air, so a reference that arrives
before the marker is kept. The reference symbols of a skipped received frame
are accepted and discarded as they arrive, and ``o_ref_tready`` stays high for
them even when all four stored symbols are in use. Those stored before the
frame was skipped are discarded once the symbols ahead of them have been used,
so a skipped frame does not hold the mapper.

Reference beats are accepted and discarded while ``ENABLE`` is clear, the
framer is idle, and no framed symbol still waits for its reference, and also
between ``ENABLE`` rising and the first ``TUSER``. A framed symbol waits for
its reference from its first useful sample until its transforms start, also in
the cycles after the last sample of a run in which the framer is already
idle. So a reference that arrives late at the end of a run still pairs with
its symbol, and stale frames sent
after an abort never pair with the next run. A reference older than the
symbol the block needs is discarded. A received symbol whose reference can no
longer arrive (the stream has moved on to a later symbol, or the packet was
discarded) is dropped.

The reference of a dropped symbol is discarded once the transforms have
reached that symbol, that is once every earlier symbol has been processed or
dropped. This holds whether the reference was stored before the drop or
arrives after it, and in the latter case it takes a place in the store only
until its last beat. Symbols dropped before the first symbol of a run that
waits for its reference are the exception. Their references stay until that
symbol's reference is needed, because drops of an aborted run can still reach
the transforms after ``ENABLE`` rises again.

A late reference holds up the engine. Received symbols wait in the two symbol
buffers, and the next symbol that finds both full is dropped. Which of the
symbols that arrive while the engine catches up are dropped is free. Each
dropped symbol is counted and treated as zero.

ENABLE can be set again while symbols of the previous run still wait for
their transforms, for example when it was cleared during a frame whose last
references are late. Those symbols would ask the emptied store for
references of the new run, so the block first drops them as an ``ABORT``
written while the framer is idle would: they are counted in their frame's
header, which is not flagged ``ABORTED``, and their references are discarded
when they arrive. ENABLE takes effect for the framer and the reference store
in the cycle after that abort. If the framer is still in the last
frame of the previous run, the abort waits for the end of that frame, so the
run ends there as if ENABLE had stayed clear. The block does this whenever the
framer has run since the last abort and the block has not been idle (as
``STATUS.IDLE`` shows it) since, and otherwise ENABLE takes effect at once. ``CTRL.ENABLE`` reads 1 from
the write on. Markers and reference beats that arrive before ENABLE has taken
effect are treated as if ENABLE were clear. ENABLE has taken effect by the
time a read of ``STATUS``, started after the write, returns with ``RUNNING``
clear, and the mapper should start the new run's references only after that.

Registers
---------

The register block is an APB4 slave with 32-bit registers in a 4 KB space.
Registers take full-word writes only: a write whose ``PSTRB`` is not
``4'b1111`` gets ``PSLVERR`` and changes nothing. Accesses complete with no
wait state, except the table data ports, which hold ``PREADY`` low until the
table has been read or written. ``PREADY`` is low during reset. Unused bits read
0 and ignore writes. A read returns the state of its setup cycle.

Configuration registers are written freely into a shadow copy and take effect
at the first frame start (cycle ``T``, Abort, errors and reset) after the
access cycle of the ``CTRL`` write that sets ``COMMIT``, unless an ``ABORT``
cancels that start. ``COMMIT`` then reads 0 from ``T + 1``. A frame start
without a pending commit uses the committed copy, which holds the reset values
until the first commit. Run settings and buffer bases are written only while
they are not in use. Everything else acts at once.

=======  =======================  ======  ===========================================
Offset   Name                     Access  Description
=======  =======================  ======  ===========================================
0x000    ``ID``                   RO      0x4C48_0110
0x004    ``CTRL``                 RW      enable, commit, abort, counter clear
0x008    ``STATUS``               RO      idle, running, commit pending, live contexts
0x00C    ``IRQ_STATUS``           W1C     interrupt status
0x010    ``IRQ_ENABLE``           RW      interrupt enables
0x014    ``FRAME_CFG``            RW      frame length, clutter removal, banks (config)
0x018    ``RANGE_START``          RW      first kept range bin (config)
0x01C    ``MARKER_OFFSET``        RW      marker offset in samples (run setting)
0x020    ``CP_COUNT``             RW      CP table length (run setting)
0x024    ``CG_CTRL``              RW      clock-gate debug override
0x030    ``CT_BASE_LO``           RW      corner-turn region base [31:12] (base)
0x034    ``CT_BASE_HI``           RW      corner-turn region base [39:32] (base)
0x038    ``MAP_BASE_LO``          RW      map region base [31:12] (base)
0x03C    ``MAP_BASE_HI``          RW      map region base [39:32] (base)
0x040    ``LIST_BASE_LO``         RW      detection list base [31:12] (base)
0x044    ``LIST_BASE_HI``         RW      detection list base [39:32] (base)
0x048    ``CHAN_BASE_LO``         RW      channel map region base [31:12] (base)
0x04C    ``CHAN_BASE_HI``         RW      channel map region base [39:32] (base)
0x050    ``CFAR_CFG``             RW      detector mode, rank, guard and training (config)
0x054    ``CFAR_ALPHA``           RW      detector scales (config)
0x058    ``CFAR_RANGE``           RW      detector range limits (config)
0x05C    ``DET_CAP``              RW      detection list cap (config)
0x060    ``COEF_ADDR``            RW      coefficient table pointer
0x064    ``COEF_DATA``            RW      coefficient table data port
0x068    ``WIN_ADDR``             RW      window table pointer
0x06C    ``WIN_DATA``             RW      window table data port
0x080    ``SCALE0..15``           RW      scale registers, 0x080 + 4 x code (config)
0x0C0    ``SYM_FRAMED``           RO      symbols framed
0x0C4    ``SYM_DONE``             RO      symbols processed
0x0C8    ``SYM_DROPPED``          RO      symbols dropped
0x0CC    ``FRAMES_SKIPPED``       RO      frames skipped for lack of a context
0x0D0    ``REF_ERRORS``           RO      reference errors
0x0D4    ``AXI_ERRORS``           RO      bursts with an error response
0x0D8    ``FRAME_SEQ``            RO      sequence number of the last frame started
0x0DC    ``LATENCY_LAST``         RO      latency of the last completed frame, clocks
0x0E0    ``LATENCY_MAX``          RO      largest frame latency since reset, clocks
0x0E8    ``CYCLES_LO/HI``         RO      clock cycles since reset or clear (64 bit)
0x0F0    ``XFORM_EN_LO/HI``       RO      cycles the shared engine was clocked
0x0F8    ``DOPPLER_EN_LO/HI``     RO      cycles the Doppler engine was clocked
0x100    ``CP_TABLE0..63``        RW      CP table, 0x100 + 4 x index (run setting)
0x200    ``CFAR_EN_LO/HI``        RO      cycles the detector was clocked
=======  =======================  ======  ===========================================

Any other address gets ``PSLVERR`` and reads 0. A write to a read-only
register gets ``PSLVERR`` and changes nothing.

Fields
~~~~~~

=================  =======  =====  ====================================================
Register           Bits     Reset  Field
=================  =======  =====  ====================================================
``CTRL``           [0]      0      ``ENABLE``: run; cleared by ``ABORT``
``CTRL``           [1]      0      ``COMMIT``: write 1 to request; reads 1 until the
                                   shadow configuration is applied at a frame start
                                   that no ``ABORT`` cancels
``CTRL``           [2]      0      ``ABORT``: write 1 to abort the run; reads 0
``CTRL``           [3]      0      ``CYCLES_CLEAR``: write 1 to clear the cycle
                                   counters; reads 0
``STATUS``         [0]      1      ``IDLE``: framer idle, no live context, no work in
                                   any unit and no burst outstanding
``STATUS``         [1]      0      ``RUNNING``: framer not idle
``STATUS``         [2]      0      ``COMMIT_PENDING``
``STATUS``         [6:4]    0      ``CTX_LIVE``: one bit per frame context
``IRQ_*``          [0]      0      ``FRAME_DONE``: a context was released
``IRQ_*``          [1]      0      ``MAP_DONE``: a map header was acknowledged
``IRQ_*``          [2]      0      ``SYM_DROPPED``: a symbol was dropped
``IRQ_*``          [3]      0      ``AXI_ERROR``: a burst got an error response
``IRQ_*``          [4]      0      ``LIST_OVERFLOW``: a detection list overflowed
``IRQ_*``          [5]      0      ``REF_ERROR``: a reference error was counted
``FRAME_CFG``      [1:0]    2      ``FLEN``: 0 = 128, 1 = 256, 2 = 512 symbols; 3 is
                                   refused
``FRAME_CFG``      [4]      0      ``CLUTTER_EN``: remove the slow-time mean
``FRAME_CFG``      [8]      0      ``COEF_EN``: apply the frequency coefficients
``FRAME_CFG``      [9]      0      ``COEF_BANK``
``FRAME_CFG``      [12]     0      ``WIN_EN``: apply the slow-time window
``FRAME_CFG``      [13]     0      ``WIN_BANK``
``FRAME_CFG``      [16]     0      ``CHAN_EN``: write the channel map; refused
                                   when set in a build without the map export
``RANGE_START``    [9:0]    0      first kept bin, 0 to 768; larger is refused
``MARKER_OFFSET``  [15:0]   0      samples from the marker beat to the first frame
``CP_COUNT``       [6:0]    56     table entries in use, 1 to 64; others refused
``CP_TABLE[i]``    [7:0]    \*     prefix length in samples; entry 0 is 136, the
                                   rest 72
``CG_CTRL``        [0]      0      force the shared-engine clock on
``CG_CTRL``        [1]      0      force the Doppler-engine clock on
``CG_CTRL``        [2]      0      force the detector clock on
``*_BASE_LO``      [31:12]  0      base address bits [31:12]; bits [11:0] read 0
``*_BASE_HI``      [7:0]    0      base address bits [39:32]
``CFAR_CFG``       [0]      0      ``MODE``: 0 = cell average, 1 = ordered statistic
``CFAR_CFG``       [8:4]    12     ``K``: rank of the ordered statistic, 1 to
                                   2 x ``TRAIN_D``
``CFAR_CFG``       [13:12]  2      ``GUARD_R``: guard rows each side, 0 to 2
``CFAR_CFG``       [18:16]  4      ``TRAIN_R``: training rows each side, 1 to 4
``CFAR_CFG``       [22:20]  4      ``GUARD_D``: guard cells each side, 0 to 4
``CFAR_CFG``       [27:24]  8      ``TRAIN_D``: training cells each side, 1 to 8
``CFAR_ALPHA``     [15:0]   0x200  ``ALPHA_R``, unsigned 8.8
``CFAR_ALPHA``     [31:16]  0x100  ``ALPHA_D``, unsigned 8.8
``CFAR_RANGE``     [7:0]    0      ``MIN_RANGE``
``CFAR_RANGE``     [15:8]   255    ``MAX_RANGE``
``DET_CAP``        [10:0]   256    list cap, 1 to 1024; others refused
``COEF_ADDR``      [9:0]    0      table index, advanced after every data access
``COEF_ADDR``      [16]     0      bank
``WIN_ADDR``       [8:0]    0      table index, advanced after every data access
``WIN_ADDR``       [16]     0      bank
``*_DATA``         [15:0]   --     table word at the pointer
``SCALE[code]``    [15:0]   \*     unsigned 6.10; code 1 = 1448 (QPSK), 2 = 3238
                                   (16-QAM), 3 = 6636 (64-QAM), 4 = 13351 (256-QAM),
                                   5 = 26742 (1024-QAM), others 0
=================  =======  =====  ====================================================

Counters are 32 bits, count from 0 after reset and wrap. A 64-bit counter is
read low half first: reading ``_LO`` captures the high half, which the next
read of ``_HI`` returns. The frame latency is counted from the cycle channel 0
accepts the beat that holds the last useful sample of the frame to the third
cycle after the one in which the write response of the frame's final list
header is accepted. A build without the detector ends the count three cycles
after the response of the frame's last final map header, power or channel
map.

The scale registers hold the inverse of the constellation normalisation, and
with it any power offset between DMRS and data. Codes 6 to 15 are free for
software, and a code whose register is 0 masks its subcarriers.

Refused writes
~~~~~~~~~~~~~~

A write is judged in its setup cycle, where ``PWDATA`` is already valid, so
``PREADY`` and ``PSLVERR`` come from flops. Run settings and table banks are
judged by their state in the setup cycle, and base registers by the contexts
as they stand in the access cycle. A frame that starts in ``T`` holds its
context from ``T + 1`` for this rule (Frame contexts), so a base write whose
access cycle is ``T + 1`` or later is refused, and one whose access cycle is
``T`` is accepted and applies to that frame.

Each case below gets ``PSLVERR`` and leaves every register and table as it was:

* a partial write (``PSTRB`` not all ones), an unmapped address, a write to a
  read-only register;
* ``FRAME_CFG.FLEN`` = 3, ``FRAME_CFG.CHAN_EN`` set in a build with
  ``MAP_EXPORT_EN`` = 0, ``RANGE_START`` above 768, ``CP_COUNT`` of 0 or above
  64, ``DET_CAP`` of 0 or above 1024;
* a ``CFAR_CFG`` write with ``GUARD_R`` above 2, ``TRAIN_R`` of 0 or above 4,
  ``GUARD_D`` above 4, ``TRAIN_D`` of 0 or above 8, or ``K`` of 0 or above
  2 x ``TRAIN_D`` of the same write, whatever the mode;
* ``MARKER_OFFSET``, ``CP_COUNT`` or a CP table entry while ``STATUS.RUNNING``
  is set;
* a base address register while any context is live (``STATUS.CTX_LIVE`` not
  zero);
* a read or write of ``COEF_DATA`` or ``WIN_DATA`` whose bank is in use.

A coefficient bank is in use when a live context has ``COEF_EN`` set and that
bank in its snapshot, when ``COMMIT`` is pending and the shadow ``FRAME_CFG``
has ``COEF_EN`` and selects that bank, or when the framer runs and the
committed ``FRAME_CFG`` has ``COEF_EN`` and selects that bank (the next frame
start would use it). The same rule with ``WIN_EN`` and ``WIN_BANK`` guards the
window banks. A refused data access does not advance the pointer.

Table access
~~~~~~~~~~~~

The coefficient tables hold ``W(k)`` for the 1024 subcarriers, in two banks of
16-bit unsigned words (``W = word / 65536``). Zero masks a subcarrier, which is
how software marks guard bands, DC and reserved subcarriers. The window tables
hold ``w(m)`` for up to 512 symbols in two banks in the same format. Software
writes ``*_ADDR`` once and then streams words through ``*_DATA``. RAM contents
are undefined after reset, so a bank must be written before a frame uses it.

Memory layouts
--------------

All base addresses are 4 KB aligned. The regions of the three contexts are
fixed in size for the largest frame, so they never overlap whatever ``M`` the
frames use, and each context's region is written only by its own frame.

Corner-turn region
~~~~~~~~~~~~~~~~~~

Context ``k`` owns 2 MB at ``CT_BASE + k x 0x20_0000``. The sample of kept
bin ``r`` (0 to 255), symbol ``m`` and channel ``c`` is at byte offset::

    ((r / 2) x M + m) x 32 + (r mod 2) x 16 + c x 4

Each sample is 32 bits, I in the low half and Q in the high half, at the
sample's own exponent (kept on chip). One 16-byte beat holds the four channels
of one symbol and one bin. Tiles of 8 symbols and 2 bins are written as
16-beat bursts, and the slow-time record of a bin pair (``M x 32`` bytes) is
read as 256-beat bursts. Software has no use for this region, and its contents
are undefined.

Map region
~~~~~~~~~~

Context ``k`` writes its map at ``MAP_BASE + k x 0x8_0000`` and its header at
``MAP_BASE + 0x18_0000 + k x 64``, so the whole region is 1.5 MB plus 192
bytes. Row ``n`` (kept bin ``RANGE_START + n``) starts at offset ``n x M x 4``
and holds ``M`` cells in natural Doppler order. Cell ``d`` is at ``d x 4``.
Doppler bins 0 to ``M/2 - 1`` are zero and positive velocities, bins ``M/2``
to ``M - 1`` are negative. Each cell is an IEEE-754 binary32 power value (see
Numerics).

The header is sixteen 32-bit little-endian words:

=====  ===================================================================
Word   Content
=====  ===================================================================
0      magic 0x5052_484C
1      frame sequence number
2      ``M``
3      frame exponent, signed (for information, already folded into the cells)
4      flags: [0] ``VALID``, [1] ``ABORTED``, [2] ``AXI_ERROR``,
       [3] ``HEADERS_ONLY``, [4] ``OVERFLOW``
5      dropped symbols of the frame
6      ``RANGE_START``
7      context
8-11   zero
12     time stamp [31:0]
13     time stamp [63:32]
14-15  zero
=====  ===================================================================

The header is written twice. Before the first row of a frame, the header is
written with ``VALID`` clear and the flags word zero, and the rows start only
after its write response. The opening header already carries the time stamp.
After the write response of the last row, the final header is written with
``VALID`` set. A frame's map can be overwritten by a later frame of the same
context as soon as the context is released, so software must read a map as
follows: read the header and check ``VALID`` and the sequence number, read the
rows, then read the header again. If the second read shows the same sequence
number with ``VALID`` set, the rows belong to that frame.

Channel map region
~~~~~~~~~~~~~~~~~~

With ``FRAME_CFG.CHAN_EN`` in its snapshot, a frame also writes its channel
map: the complex Doppler spectrum of every channel before the magnitude and
the channel sum. This is what an angle-of-arrival estimator needs, because
the phase across channels is lost in the power map. The channel map is built
only with ``MAP_EXPORT_EN``.

Context ``k`` writes its channel map at ``CHAN_BASE + k x 0x20_0000`` and its
header at ``CHAN_BASE + 0x60_0000 + k x 64``, so the whole region is 6 MB plus
192 bytes. Row ``(c, n)`` holds channel ``c`` (0 to 3) of kept bin
``RANGE_START + n`` and starts at offset ``(c x 256 + n) x M x 4``. It holds
``M`` cells in natural Doppler order, as in the power map, and cell ``d`` is
at ``d x 4``. Each cell is a 32-bit complex value in block floating point
(see Channel map cell):

=======  =====  ==============================================================
Bits     Field  Meaning
=======  =====  ==============================================================
[11:0]   I      signed mantissa of the real part
[23:12]  Q      signed mantissa of the imaginary part
[31:24]  E      signed exponent, the value is ``(I + jQ) x 2^E``
=======  =====  ==============================================================

The header is sixteen 32-bit little-endian words, with the two-write rule of
the map header:

=====  ===================================================================
Word   Content
=====  ===================================================================
0      magic 0x4D43_484C
1      frame sequence number
2      ``M``
3      frame exponent, signed (for information, already folded into the
       cells)
4      flags, as in the map header
5      dropped symbols of the frame
6      ``RANGE_START``
7      context
8-11   zero
12     time stamp [31:0]
13     time stamp [63:32]
14-15  zero
=====  ===================================================================

The opening header (``VALID`` clear, flags zero) is written before the first
row of the frame, and rows start only after its write response. The final
header, with ``VALID`` set, is written after the write response of the last
row. A frame with headers only gets the two headers and no row. Rows of the
channel map and of the power map can be written in any order relative to
each other, and so can the final headers of the two maps and of the list.
Words 3 and 5 follow the same rule as in the map header.

At full rate the channel map adds one cell per Doppler engine clock, 0.25
beat per clock while the Doppler engine runs (1.2 GB/s at 307.2 MHz), four
times the load of the power map. Over a 512-symbol frame this is 2 MB, 0.15
beat per clock of the frame on average. The Doppler engine may stall while
the channel map rows wait for memory, and the targets of the block (no drop
at ``M`` = 512, the list within 2.5 ms) hold with the channel map on while the
memory accepts write beats in at least 40% of the cycles.

Detection list region
~~~~~~~~~~~~~~~~~~~~~

Context ``k`` writes its list at ``LIST_BASE + k x 0x8000``: a 64-byte header
followed by up to ``DET_CAP`` entries of 16 bytes, in raster order (range,
then Doppler). Entry ``i`` is at offset ``64 + i x 16``. Detection describes
what makes an entry.

=====  ===================================================================
Word   Entry content
=====  ===================================================================
0      [7:0] row (kept bin index), [24:16] Doppler bin
1      cell power, binary32 as in the map
2      range training sum ``SR``, binary32 in the units of the map
3      Doppler statistic ``SD`` (training sum, or the ``K``-th smallest
       training cell), binary32 in the units of the map
=====  ===================================================================

=====  ===================================================================
Word   Header content
=====  ===================================================================
0      magic 0x5444_484C
1      frame sequence number
2      entries written, the smaller of detections found and ``DET_CAP``,
       whether or not their writes succeeded
3      flags, as in the map header, with ``OVERFLOW`` when detections past
       ``DET_CAP`` were dropped
4      ``DET_CAP``
5      ``M``
6      ``RANGE_START``
7      context
8      detections found, written or not
9-11   zero
12     time stamp [31:0]
13     time stamp [63:32]
14-15  zero
=====  ===================================================================

The list header follows the same two-write rule as the map header. The
opening header has words 2, 3 and 8 zero and the other words, the time stamp
included, as in the final header. Entries are written in order, after the opening header's response, in
bursts of 1 to 16 beats that never cross a 4 KB boundary. How entries are
grouped into bursts is free. The final header is written after the response
of the last entry. A frame with headers only gets the two headers and no
entry.

Frames with errors
~~~~~~~~~~~~~~~~~~

A frame that is aborted, or whose tile write got an error response, is
finished with headers only: ``HEADERS_ONLY`` and ``ABORTED`` or ``AXI_ERROR``
are set in the final header, and no row is written, because the corner-turn
region may still hold an older frame's samples. A failed read beat is used as
zero and a failed map write is not retried. In both cases the frame runs to
the end and ``AXI_ERROR`` is set in its header. The next frame starts clean.
A failed entry write or opening header write is not retried either, the
entries after it are still written, and the list runs to its final header,
which has ``AXI_ERROR`` set. The same holds for the rows of a map whose
opening header failed, and for the rows of a channel map, which follow the
rules of the power map rows. Each header carries the frame's flags as
they stand when it is written, so the map header of a frame does not show an
error of a list write that came after it, and the other way round.

Detection
---------

The detector works on the map cells of a frame as the Doppler engine produces
them, whether or not the map export is built, and it is configured by the
frame's snapshot of ``CFAR_CFG``, ``CFAR_ALPHA``, ``CFAR_RANGE`` and
``DET_CAP``. Rows are ``n = 0 .. 255`` (kept bins), Doppler bins ``d = 0 ..
M - 1``, and Doppler indices are taken modulo ``M``.

All arithmetic is on integers. Each binary32 cell ``P`` is turned into its
fixed-point form ``X = P x 2^(4 - 2E)``, where ``E`` is the frame exponent
(map header word 3). The Doppler engine produces every cell as an integer
multiple of ``2^(2E - 4)`` below ``2^62`` before rounding to 24 significant
bits, so ``X`` is an exact integer of at most 63 bits. Cells are always
finite. Bits of ``X`` below
``2^0`` are dropped, which can only happen for frame exponents below -60.

A cell ``(n, d)`` is a detection when all four tests below pass:

1. Range test, ``256 x X(n, d) > ALPHA_R x SR``. The range training sum
   ``SR`` is the sum of the lower side, rows ``n - GUARD_R - TRAIN_R .. n -
   GUARD_R - 1``, and the upper side, rows ``n + GUARD_R + 1 .. n + GUARD_R +
   TRAIN_R``, all in column ``d``. A side that does not lie whole inside rows
   0 to 255 is replaced by the other side, so near the edges ``SR`` is twice
   one side.
2. Doppler test, ``256 x X(n, d) > ALPHA_D x SD``. The training cells are
   ``(n, d - GUARD_D - j)`` and ``(n, d + GUARD_D + j)`` for ``j = 1 ..
   TRAIN_D``, circular in Doppler. With ``MODE`` 0, ``SD`` is their sum. With
   ``MODE`` 1, ``SD`` is the ``K``-th smallest of the ``2 x TRAIN_D`` values
   (``K`` = 1 is the smallest), counting equal values separately.
3. Peak test. ``X(n, d)`` is larger than each neighbour that comes before it
   in raster order and at least as large as each neighbour that comes after
   it. The neighbours are the cells ``(n + a, d + b)`` for ``a, b`` in -1, 0,
   1, not both 0, with Doppler circular and rows outside 0 to 255 left out.
   Raster order compares the row, then the Doppler index 0 to ``M - 1``, so
   for ``d = 0`` the neighbour at ``M - 1`` comes after it. A plateau of equal
   cells is thus reported once, at its first cell in raster order.
4. Row test, ``MIN_RANGE <= n <= MAX_RANGE``.

The scales hold the inverse of the training count, so an average threshold
of ``T`` times the mean is ``ALPHA_R = 256 x T / (2 x TRAIN_R)``. For
example, a 12 dB range threshold over 8 training rows is ``ALPHA_R =
0x0200``. With ``ALPHA`` at zero a test passes for every nonzero cell.

Detections are numbered in raster order. The first ``DET_CAP`` are written
to the list as entries, and later ones are only counted in header word 8.
When any is left out, the final header has ``OVERFLOW`` set and
``LIST_OVERFLOW`` is raised once for the frame. Entry words 2 and 3 are
``SR x 2^(2E - 4)`` and ``SD x 2^(2E - 4)`` rounded to binary32 (round to
nearest even), so in ordered-statistic mode word 3 is exactly the chosen
training cell. A frame with headers only has no cells, and its list holds no
entry.

The detector takes one cell per clock and keeps up with the Doppler engine at
full rate. It decides row ``n`` once row ``n + 6`` has arrived, whatever
the guard and training settings, and the last six rows after the frame's last
cell, so the list of a 512-symbol frame is complete a few thousand clocks
after its last map row.

Interrupts
----------

Each event sets its bit in ``IRQ_STATUS``. ``o_irq`` is high from the cycle
after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set until the cycle after none
is. Bits are cleared by writing 1.

Abort, errors and reset
-----------------------

Writing ``CTRL.ABORT`` ends the current frame at once and clears ``ENABLE``.
Symbols already framed but not yet transformed are dropped and counted, the
partial staging group is closed, and the frame is finished with headers only
and ``ABORTED`` set. Frames already in the back end finish normally. The framer
waits for ``ENABLE`` and a marker again, and the reference store is emptied
when ``ENABLE`` is set.

Which frame an ``ABORT`` stops is decided at the ports, whatever the skew of
the streams and wherever a frame boundary falls in a beat. The cycle of an
``ABORT`` is the access cycle of the ``CTRL`` write that sets it. A frame ends
in cycle ``E``, in which channel 0 accepts the beat that holds its last
sample, and the next frame starts in cycle ``T``, in which channel 0 accepts
the beat that holds that frame's first sample. ``T`` equals ``E`` when the
boundary falls inside a beat, and is the next beat of channel 0 otherwise.
The first frame of a run starts with the beat that holds sample
``MARKER_OFFSET`` of the run and has no ``E``, and an ``ABORT`` up to its ``T``
ends the run before that frame starts.

=====================  ==================================  =====================================
``ABORT`` in cycle     frame that ends in ``E``            frame that starts in ``T``
=====================  ==================================  =====================================
before ``E``           aborted: headers only, ``ABORTED``  does not start
``E`` to ``T``         completes, not flagged ``ABORTED``  does not start: no context, no
                                                           sequence number
``T + 1`` or later     completes, not flagged ``ABORTED``  starts and is aborted: headers only,
                                                           ``ABORTED``
=====================  ==================================  =====================================

A frame that completes this way gets its map and list, but its symbols that
still wait for their transforms at the ``ABORT`` (at least its last, when the
``ABORT`` comes before ``T + 1``) are dropped and counted in its header. A
frame that starts and is aborted takes its context and sequence number, or is
skipped if no context is free, and usually ends before its first useful
sample, so its header counts no symbol. For example, with the streams at full
rate and the boundary between two beats, ``E`` is ``T - 5``, and an ``ABORT``
written in any of the cycles ``T - 5`` to ``T`` lets the frame end in ``E``
complete and starts nothing.

An error response (SLVERR or DECERR) on any burst counts once in
``AXI_ERRORS``, raises ``AXI_ERROR``, and flags the frame the burst belongs to.

There is one clock and one reset. ``i_rst_n`` is also the reset of the AXI
interface (ARESETn): the memory side must be reset with the block, and no
burst survives a reset. Software that wants to keep the interconnect running
clears ``ENABLE`` and waits for ``STATUS.IDLE``, which means no frame is live
and no burst is outstanding. While ``i_rst_n`` is low, ``o_rx_tready``,
``o_ref_tready``, every AXI ``VALID`` and ``READY`` output and ``o_apb_pready``
are low, so no port accepts a transfer. Clock gates are open during reset so
the reset reaches every flop. After reset all registers hold their reset
values, counters are zero, no context is live, and the framer is idle. RAM
contents are undefined and nothing depends on them before they are written.
A transfer offered in the first cycle after reset is accepted normally.
An APB transfer that meets a reset is not lost. When its setup phase fell in
reset, or reset came during its access phase, the first cycle after reset in
which ``PSEL`` is high is taken as its setup phase, and the transfer then
completes as a new one with the address, data and direction that the master
holds. A write cut by a reset therefore takes effect after it.

The block joins the receive channels by beat count, so it cannot tell which
beats of each channel were lost while ``o_rx_tready`` was low. The digital
front end must therefore restart its four streams aligned after a reset of
the block (for example by being reset with it), so that the first beat of
every channel after reset belongs to the same sampling instant.

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests that meet
     - Outcome
   * - ``COMMIT`` whose access cycle is ``T`` of a frame
     - the frame uses the previous committed copy, and the commit applies at the next frame start
   * - configuration written while ``COMMIT`` is pending
     - the written value is part of the commit when its access cycle is before
       the frame start ``T`` that applies the commit, and waits for the next
       ``COMMIT`` when it is ``T`` or later
   * - W1C of an ``IRQ_STATUS`` bit in the cycle its event fires
     - the bit stays set
   * - counter read in the cycle it increments
     - the read returns the value before the increment
   * - ``ABORT`` in the cycle ``T`` in which channel 0 accepts the beat
       that holds the first sample of a frame, or in an earlier cycle after
       the beat that holds the last sample of the frame before
     - the frame does not start and takes no context or sequence number. The
       frame before it is treated as in the idle case below: it is not flagged
       ``ABORTED`` and gets its map and list, and its symbols that still wait
       for their transforms (at least its last) are dropped and counted in its
       header
   * - ``ABORT`` in cycle ``T + 1`` or later
     - the frame starts and is aborted with headers only, and the frame
       before completes as in the row above (see Abort, errors and reset)
   * - a second ``ABORT`` before the first has taken effect
     - both act as one abort
   * - ``ABORT`` while the framer is idle
     - ``ENABLE`` is cleared. Symbols of the last frame that still wait for
       their transforms are dropped and counted in that frame's header, which
       is not flagged ``ABORTED``
   * - ``ENABLE`` cleared during a frame
     - the frame completes and the framer goes idle at its end, also when
       ``ENABLE`` is set again before the end
   * - ``CTRL`` write that clears ``ENABLE`` with its access cycle in ``T`` of
       a frame
     - the frame starts and completes, and the framer goes idle at its end. With
       the access cycle in ``T - 1`` the frame does not start
   * - ``COMMIT`` pending and ``ABORT`` in cycle ``T``
     - the start is cancelled and applies nothing: ``COMMIT`` and
       ``COMMIT_PENDING`` read 1 in every cycle until a later frame start
       applies the commit
   * - ``ENABLE`` set while symbols of the previous run still wait for their
       transforms
     - those symbols are dropped first as in the idle ``ABORT`` case above,
       and ``ENABLE`` takes effect after that (see Pairing with received
       frames)
   * - ``ABORT`` while such an ``ENABLE`` waits for the framer's last frame
     - ``ENABLE`` is cleared and never takes effect. The frame is aborted as
       in any ``ABORT`` during a frame
   * - ``CTRL`` write that clears ``ENABLE`` while it waits for the framer's
       last frame
     - ``ENABLE`` never takes effect and nothing is dropped. The frame
       completes and its late references still pair
   * - table access to a bank in use
     - refused with ``PSLVERR``
   * - run setting written while running
     - refused with ``PSLVERR``
   * - base address written while a context is live
     - refused with ``PSLVERR``
   * - marker while running
     - ignored
   * - events of several units in one cycle
     - every event is counted
   * - responses of different IDs
     - any order, accepted as they come
   * - final map header and final list header of one frame
     - either order; the context is released after both responses

Numerics
--------

Every number in the datapath is a block-floating-point value: an integer
mantissa and an exponent shared by a block, where ``v`` with exponent ``e``
stands for ``v x 2^e`` in units of an input sample. Every rounding step rounds
to nearest with ties to even. Nothing saturates except the corner-turn
rounding and the input clipping that the radio already applied.

=========================  =====================================================
Boundary                   Format
=========================  =====================================================
receive samples            16-bit I and Q, exponent 0
engine input               18-bit I and Q; the block is shifted left by ``s``
                           so that its largest component ``p`` meets
                           ``2^15 < p x 2^s <= 2^16`` (half scale), exponent
                           ``-s`` plus the block's exponent
engine stages              ten radix-2 stages, each ``(a + b) / 2`` and
                           ``(a - b) / 2`` with rounding, exponent plus one
                           per stage; twiddles 18-bit with 16 fraction bits;
                           each complex product rounded back to 18 bits
engine output              ``sum x[n] e^(-j2 pi kn/N)`` (FFT) or
                           ``sum X[k] e^(+j2 pi kn/N)`` (IFFT), no 1/N
frequency buffer           18-bit I and Q and a block exponent
corner-turn samples        16-bit I and Q rounded from 18 bits, exponent + 2
Doppler input              20-bit I and Q with two fraction bits at the frame
                           exponent, the largest exponent of any processed
                           symbol and channel of the frame
map cells                  IEEE-754 binary32, round to nearest even
=========================  =====================================================

The guard bit of the half-scale entry is needed because a rotation can turn a
component into the full magnitude, up to sqrt(2) times the largest component.
A clipped input of (32767, 32767) becomes (46340, 0) times the scale at the
twiddle ``e^(-j pi/4)``. With the entry at half scale and a halving in every
stage, the magnitude never grows past its entry bound.

Map cell
~~~~~~~~

Let ``Y[c][m](k)`` be the FFT of the 1024 useful samples of channel ``c`` and
symbol ``m``, and ``L``, ``code`` the reference level and scale code of bin
``k``. The divider forms::

    F[c][m](k) = Y[c][m](k) x conj(L) x R(|L|^2) x G(code) x W(k)

where ``R(|L|^2) = 1 / |L|^2`` from a constant table with an entry for every
level pair the rule allows, ``G`` is the scale register divided by 1024, and
``W`` is the coefficient divided by 65536, or exactly 1 when ``COEF_EN`` is
clear. Masked bins are zero. The range profile is the IFFT of the divided bins
with no normalisation, ``r[c][m](n) = sum over k of F[c][m](k) e^(+j2 pi kn/1024)``,
and only bins ``n = RANGE_START .. RANGE_START + 255`` are kept. A dropped or
blank symbol has ``r = 0``. With ``CLUTTER_EN``, the mean of ``r`` over the
processed, non-blank symbols of the frame is subtracted from each of them per
bin and channel. The map cell of row ``n`` and Doppler bin ``d`` is::

    P(n, d) = sum over c of | sum over m of w(m) r[c][m](n) e^(-j2 pi md/M) |^2

with ``w(m)`` the window word ``m`` divided by 65536, or exactly 1 when
``WIN_EN`` is clear. ``m`` is the symbol index within the frame, so a frame
of ``M`` symbols uses window words 0 to ``M - 1``. This is the periodogram of the reference thesis (equation 2.31)
without its ``1 / NM`` factor, summed over the four channels.

Divider and corner turn
~~~~~~~~~~~~~~~~~~~~~~~

The divider works in floating point per bin. The reciprocal table holds an
18-bit mantissa and an exponent for each level pair, the product of scale
register and coefficient is normalised to 18 bits, and the products with the
FFT output and ``conj(L)`` are exact. Each bin is stored in the frequency
buffer as two 18-bit mantissas with a shared exponent, the larger magnitude
in ``[2^15, 2^16]``. When the engine reads the block back, each bin is shifted
with rounding to the exponent of the largest bin of the block, so the largest
component enters the IFFT at half scale and weak bins keep their precision
until that point. The rounding error of a read is at most 1.5 LSB per
component. The corner turn divides each kept bin by 4 with rounding, saturates it to 16
bits (only values of 131070 and above reach the limit) and records the block
exponent plus 2 per symbol and channel. On the read side each sample is shifted
right, with rounding, by the frame exponent minus its own exponent (a shift of
17 or more gives zero), so every sample of the frame shares one exponent. The
clutter mean is the exact 25-bit sum times ``round(2^25 / N)`` from a constant
table, rounded to a quarter LSB, where ``N`` is the number of processed,
non-blank symbols of the channel. The mean is subtracted at that precision,
and the Doppler engine takes the samples with their two fraction bits. We keep
the fraction bits for the channel map, because the rounding error of the mean
is repeated in all ``N`` samples and adds up at Doppler 0, to at most about
``N / 8`` LSB per component. With a mean rounded to whole LSBs it would reach
``N / 2`` LSB, which the squared power map hides but the channel map shows.
The Doppler engine grows its words by one bit per stage, sums the power of the
four channels exactly, and folds the frame exponent into the binary32 cells.

Channel map cell
~~~~~~~~~~~~~~~~

A channel map cell holds ``X[c](n, d) = sum over m of w(m) r[c][m](n)
e^(-j2 pi md/M)``, the term inside the magnitude of the map cell formula
above, in units of an input sample. Clutter removal follows the same rule as
for the map cell, with the same mean per bin and channel, so the four channel
cells of a bin add up to its map cell. Let ``a + jb`` be the Doppler engine's
output for that cell, integers at exponent ``f`` (the frame exponent with the
engine's own growth folded in). The cell exponent ``E`` is the smallest
integer of at least -128 for which ``round(a x 2^(f - E))`` and
``round(b x 2^(f - E))`` both lie in -2048 to 2047, with rounding to nearest
and ties to even, and those are ``I`` and ``Q``. A zero output gives ``I = Q
= 0`` and ``E = -128``. Every cell with ``E`` above -128 therefore has the
larger of ``|I|`` and ``|Q|`` at 1024 or more (or a rounded value that
reached 2048 and was taken at ``E + 1``). Cells of different channels,
frames and blocks compare directly.

The scoreboard's per-cell bound against a double-precision model is
``|X - X_model| <= 2^-10 x |X_model| + 2^-12 x Xmax``, where ``Xmax`` is the
largest ``|X_model|`` of the frame's channel map, and the sum over the four
channels of ``|X|^2`` agrees with the power map cell within the power map's
own bound. Both bounds hold on the three-target scene at 20 dB SNR per
channel or more. A scene of noise alone spreads each range profile over many
bins, which then use few of the 16 corner-turn bits, and its cells can differ
from the double-precision model by a few percent rms.

Error budget
~~~~~~~~~~~~

The accuracy target is the thesis three-target scene (Table 3.2, 28 GHz) at
20 dB SNR per channel: peaks in exactly the range and Doppler bins of a
double-precision NumPy periodogram, and peak-to-noise within 0.5 dB of it. A
loss of 0.5 dB in peak-to-noise corresponds to added quantisation noise at
-9.6 dB relative to the scene's own noise in the map, so every stage has to
keep its rounding noise well below the thermal noise of the received samples.
At 20 dB SNR the thermal noise sits 20 dB below the signal of a block, so a
stage whose quantisation noise is 60 dB below the block signal adds noise 40
dB below the thermal noise.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - Quantisation noise to block signal
     - Source
   * - forward and inverse transform, 18 bits, half-scale entry
     - -67 dB (worst of 60 random full-scale blocks: -67.8 dB)
     - measured, ``make run-xform_engine``
   * - divider, 18 bits kept, block peak renormalised
     - about -90 dB
     - estimate from word lengths
   * - corner turn, 16 bits at the block exponent
     - about -85 dB of the block's full scale, less for a flat profile
     - estimate from word lengths
   * - alignment to the frame exponent
     - about -85 dB plus 6 dB per bit of exponent spread
     - estimate, a 3-bit spread gives about -67 dB
   * - Doppler engine and binary32 cells
     - about -80 dB
     - estimate from word lengths

Summed, the datapath noise stays about 40 dB below the thermal noise of the
standard scene, so the 0.5 dB target has a wide margin. The margin narrows
where the corner turn shifts a symbol whose block peak is much weaker than the
strongest symbol of the frame, for example a saturating near reflector in some
symbols only. The end-to-end tests check the target on the three-target scene,
and the scoreboard's per-cell bound is
``|P - P_model| <= 2^-12 x max(P) + 2^-8 x P_model`` on the three-target scene
at 20 dB SNR or more. A flat profile, such as noise alone, keeps fewer
corner-turn bits than one with a strong peak.

Clock gating and measurement
----------------------------

The shared engine and the Doppler engine are clocked only in cycles where they
advance, and the detector's decision pipeline only while it holds cells not
yet decided or detections not yet handed to the list writer. The shared engine runs 2048 clocks for each 2740-clock symbol at full
rate, plus a flush of its pipeline at the end of each frame, and the Doppler
engine runs ``4 x 256 x M`` clocks per frame plus a flush. ``CG_CTRL`` forces
each clock on for debug, and ``i_test_en`` forces every gate open. The
enabled-cycle counters give the load over any interval, and the requirements
bound it at 80% for the shared engine and 45% for the Doppler engine at full
rate.
