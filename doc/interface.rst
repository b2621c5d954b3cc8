Frogbit-LS interface specification
==================================

Frogbit-LS is an eight-lane lossless and near-lossless grayscale codec. The encoder reads source lines from
memory over an AXI4 read master, codes each of LANES vertical stripes in its own lane and sends one packet per
stripe-line on a 128-bit AXI4-Stream transmit port. The decoder takes packets from a 128-bit receive port,
decodes each stripe in its own lane and writes the reconstructed lines to memory over an AXI4 write master.
Software controls both sides through APB4 registers and one interrupt. Encoder and decoder are independent and
can run at the same time, so one block can be tested in loopback. A build can also code frames of three
components, as described in `Three-component color`_. Every section before that one specifies grayscale frames.

This document specifies everything that can be observed at the ports and registers. The coding of a
stripe-line, bit by bit, is specified in *Frogbit-LS bitstream specification*.

Parameters
----------

=========  ==============  =======  ================================================================
Parameter  Range           Default  Effect
=========  ==============  =======  ================================================================
LANES      1, 2, 4, 8      8        Number of stripes, encoder lanes and decoder lanes
MAX_BITS   8 to 16         16       Widest pixel that the build codes and decodes
ADDR_W     32 to 64        32       Width of the AXI addresses and of the base registers
COLOR      0, 1            1        1 builds the storage for three-component color frames
=========  ==============  =======  ================================================================

Ports
-----

All ports belong to one clock domain, ``clk_i``, nominally 80 MHz.

======================  =====  ===========  =========================================================
Port                    Dir    Width        Description
======================  =====  ===========  =========================================================
clk_i                   in     1            Clock
rst_ni                  in     1            Asynchronous active-low reset
paddr_i                 in     12           APB address (byte address, bits [1:0] ignored)
psel_i                  in     1            APB select
penable_i               in     1            APB enable
pwrite_i                in     1            APB write
pwdata_i                in     32           APB write data
pstrb_i                 in     4            APB write strobes (ignored: every write is a full word)
pprot_i                 in     3            APB protection (ignored)
prdata_o                out    32           APB read data
pready_o                out    1            APB ready (high: zero wait states)
pslverr_o               out    1            APB error, for an access to an unmapped address
lines_ready_i           in     1            One-cycle pulse for each source line that has landed in memory
frame_start_i           in     1            Qualifies a ``lines_ready_i`` pulse as line 0 of a frame
axi_ar*                 out    AXI4         Read address channel (ID 4 bits, ADDR_W, LEN 8, SIZE, BURST, CACHE, PROT)
axi_r*                  in     AXI4         Read data channel, 256-bit data
axi_aw*, axi_w*         out    AXI4         Write address and data channels, 256-bit data, 32 strobes
axi_b*                  in     AXI4         Write response channel
tx_tdata_o              out    128          Transmit data
tx_tlast_o              out    1            Last beat of a packet
tx_tvalid_o             out    1            Transmit valid
tx_tready_i             in     1            Transmit ready
rx_tdata_i              in     128          Receive data
rx_tlast_i              in     1            Last beat of a packet
rx_tvalid_i             in     1            Receive valid
rx_tready_o             out    1            Receive ready
irq_o                   out    1            Interrupt, active high, a level
======================  =====  ===========  =========================================================

The AXI masters drive ``axi_arcache_o`` and ``axi_awcache_o`` as 4'b0011, ``axi_arprot_o`` and
``axi_awprot_o`` as 3'b000, ``axi_arburst_o`` and ``axi_awburst_o`` as INCR and ``axi_arsize_o`` and
``axi_awsize_o`` as 32 bytes. Both use ID 0 for every transaction. The stream ports carry whole 128-bit beats,
so there is no ``tkeep``.

Reset
-----

``rst_ni`` resets the whole block. It is asserted asynchronously and released synchronously inside the block
through a two-stage synchronizer. ``rst_ni`` is also the reset of the AXI interconnect and of the stream peers,
as ``ARESETn`` is in AXI, so a reset never leaves half a burst or half a packet on a port. While ``rst_ni`` is low
and in the cycles until its release has passed the synchronizer, every port is idle: ``pready_o``,
``axi_arvalid_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_rready_o``, ``axi_bready_o``, ``tx_tvalid_o``,
``rx_tready_o`` and ``irq_o`` are low, APB accesses are not taken and ``lines_ready_i`` pulses are lost.
``pslverr_o``, ``axi_wlast_o`` and ``tx_tlast_o`` are low as well. Every control output (every output but the
address, attribute and data fields carried under a valid) is formed from reset state, so it is 0 or 1 from the
reset on, whatever the registers held before.

The first APB access may start in the first cycle after ``rst_ni`` rises. Its setup phase is held by the
protocol until ``pready_o`` is high, so an access that starts during the synchronizer delay completes as
soon as the block leaves reset. After reset every register holds its reset value, both encoder and decoder
are disabled, and all counters, context stores and buffers are empty.

Encoder
-------

Source sideband
~~~~~~~~~~~~~~~

Every source line that lands in memory, in raster order, is announced by a one-cycle pulse on
``lines_ready_i``. ``frame_start_i`` is high together with the pulse of a frame's line 0 and low otherwise.
Pulses may come in any number of consecutive cycles. The encoder keeps a credit for every pulse it has not
yet served and fetches line n only after the pulse of line n.

While the encoder is enabled and no frame is being fetched, pulses are discarded until one with
``frame_start_i``, so the encoder always starts on a frame boundary. At that frame start the encoder checks
the configuration registers. An invalid configuration stops the encoder before the frame: CTRL.ENC_EN is
cleared, STATUS.ENC_CFG_ERR and IRQ_STATUS.CFG_ERR are set, and no read is issued. The configuration is
valid when all of these hold:

* WIDTH is a multiple of 8 x LANES and WIDTH / LANES is 8 to 480,
* HEIGHT is 8 to 4095,
* BITS is 8 to MAX_BITS,
* the source container holds BITS bits (8-bit only for BITS 8, packed 10-bit for BITS up to 10, packed
  12-bit for BITS up to 12, 16-bit for any BITS),
* MODE is 0, or MODE is 1 or 2 in a build with COLOR set.

The current frame is the frame whose pulses are arriving. When the source is ahead of the encoder, this is a
later frame than the one being fetched, and the frames between wait with all their lines credited. Up to three
frames can be credited ahead of the frame being fetched. The encoder begins each of them once the frame before
it has been fetched, and that is the frame's encoder frame start, where its configuration is checked and
copied. A frame that a ``frame_start_i`` pulse has followed without a sync error has every line credited,
whatever the HEIGHT that it takes at its own frame start.

A ``frame_start_i`` pulse that arrives before the current frame's HEIGHT pulses is a sync error. The HEIGHT of
a current frame that the encoder has begun is that of its applied copy, and that of a frame not yet begun is
FRAME_SIZE.HEIGHT as it stands after the cycle of the pulse. A ``frame_start_i`` pulse that would credit a
fourth frame ahead of the frame being fetched is a sync error as well. A sync error increments SYNC_ERRORS and
sets IRQ_STATUS.SYNC_ERR. The current frame is finished with its missing lines taken as ready, so no line of
it is skipped, and the frames before it are fetched as usual. From the sync error on, every pulse that arrives
before the last line of the current frame has been fetched is discarded, the early frame start included, and
the encoder starts again at the first ``frame_start_i`` pulse after that.

The encoder frame number is 0 for the first frame after an enable from idle (see `Identification and
control`_) and increments with every frame that the encoder starts. It is carried in every packet header,
modulo 65,536.

Stopping
~~~~~~~~

Clearing CTRL.ENC_EN stops the encoder at the next frame boundary. The frame being fetched is finished and
sent, a frame that has been credited but not begun is not coded, and STATUS.ENC_BUSY falls when the last packet
has left the transmit port and the last read has completed. The encoder is then idle. If no ``lines_ready_i``
pulse arrives for 65,536 cycles while the encoder is disabled in mid-frame, the remaining lines of the frame are
taken as ready, so the encoder always reaches idle. Those lines are fetched from memory as they are.

Source memory
~~~~~~~~~~~~~

Line y of the source frame starts at byte address SRC_BASE + y x SRC_STRIDE. Base and stride are multiples of
32 bytes. Pixels of a line are stored from x = 0 upwards in one of four containers.

==========  ================  ===================================================================
Container   SRC_FMT value     Layout of pixel x
==========  ================  ===================================================================
8-bit       0                 byte x
10-bit      1                 bits [10x + 9 : 10x] of the line's little-endian bit stream
12-bit      2                 bits [12x + 11 : 12x] of the line's little-endian bit stream
16-bit      3                 bytes 2x and 2x + 1, little-endian, value in the low BITS bits
==========  ================  ===================================================================

In the little-endian bit stream, bit 8i + j is bit j of byte i. Bits above BITS in a container are ignored.
A line occupies WIDTH x container bits rounded up to whole 32-byte beats.

Read master
~~~~~~~~~~~

The read master issues INCR bursts of 1 to 16 beats of 32 bytes. No burst crosses a 4 KB boundary. Bursts of
one line are issued in address order per stripe, interleaved round-robin across the lanes, so every lane's
first pixels arrive within about one memory latency. A beat that holds pixels of two stripes is read once for
each of them. Up to 16 bursts can be outstanding, all on ID 0, so responses return in order. A burst is
issued only when the space for its data is reserved, so ``axi_rready_o`` is high whenever the block is out of
reset. A read response other than OKAY increments RD_ERRORS once per burst and sets IRQ_STATUS.AXI_ERR; the
data returned is coded as it is.

Stripes and packets
~~~~~~~~~~~~~~~~~~~

Stripe s (0 to LANES-1) is the pixels x = s x SW to (s + 1) x SW - 1 of every line, with SW = WIDTH / LANES.
Each stripe-line is coded into one packet. The NEAR of a stripe-line is chosen as described in
`Rate control and NEAR`_.

Transmit order
~~~~~~~~~~~~~~

Packets leave the transmit port in a fixed order: line y of stripes 0 to LANES-1, then line y + 1, across frame
boundaries. Each packet is sent as consecutive beats as far as ``tx_tready_i`` allows, ``tx_tvalid_o`` stays
high within a packet, and the next packet follows in the next cycle when it is ready. ``tx_tdata_o`` and
``tx_tlast_o`` are stable while ``tx_tvalid_o`` is high and ``tx_tready_i`` is low. Backpressure on the transmit
port only delays the encoder. No packet is ever dropped or reordered.

Packets
-------

A packet is a whole number of 128-bit beats with ``tlast`` on the last beat:

#. header beat 0,
#. header beat 1,
#. the payload, ceil(LENGTH / 128) beats, zero padded after its last bit,
#. one trailer beat holding the CRC.

A packet therefore has 3 to 63 beats. Within a beat, byte k is bits [8k + 7 : 8k]. Header fields are little-endian
bit fields at the positions given below. All reserved bits are zero when sent and ignored when received.

Header beat 0
~~~~~~~~~~~~~

=========  =====  =========  ================================================================
Bits       Width  Field      Meaning
=========  =====  =========  ================================================================
[15:0]     16     SYNC       16'hFB5A
[19:16]    4      VERSION    1, or 2 for a color packet
[23:20]    4      NEAR       NEAR of this stripe-line, 0 to 15
[39:24]    16     FRAME      Encoder frame number, modulo 65,536
[51:40]    12     LINE       Line number y, 0 to HEIGHT-1
[54:52]    3      STRIPE     Stripe s, 0 to LANES-1
[55]       1      RAW        The payload holds the reconstructed pixels uncoded
[56]       1      BAND       This line starts a band
[57]       1      CTXRST     The contexts were reset just before this line
[59:58]    2      COMP       Component index in a color packet, 0 to 2, else reserved
[61:60]    2      MODE       Mode of a color packet, 1 or 2, else reserved
[63:62]    2      reserved
[76:64]    13     LENGTH     Payload length in bits, 0 to SW x BITS
[127:77]   51     reserved
=========  =====  =========  ================================================================

Header beat 1
~~~~~~~~~~~~~

=========  =====  =========  ================================================================
Bits       Width  Field      Meaning
=========  =====  =========  ================================================================
[12:0]     13     WIDTH      Frame width in pixels
[15:13]    3      reserved
[27:16]    12     HEIGHT     Frame height in lines
[31:28]    4      reserved
[36:32]    5      BITS       Bits per pixel B
[39:37]    3      reserved
[43:40]    4      LANES      Number of stripes
[47:44]    4      reserved
[63:48]    16     T1         Effective gradient threshold T1
[79:64]    16     T2         Effective gradient threshold T2
[95:80]    16     T3         Effective gradient threshold T3
[111:96]   16     P0         Band-start constant: the line's first source pixel when BAND is set, else 0
[127:112]  16     reserved
=========  =====  =========  ================================================================

The effective thresholds are the THRESH register values, with a zero register value replaced by the default
for BITS as the bitstream specification gives it.

Payload
~~~~~~~

The payload is the bit string of the stripe-line as the bitstream specification defines it. Its first bit is
bit 7 of byte 0 of the first payload beat, the next bit is bit 6, and so on: bits fill each byte from its most
significant bit, and bytes fill a beat from byte 0. A RAW packet carries SW pixels of BITS bits each, in x
order, each most significant bit first, and LENGTH is SW x BITS. A coded packet has LENGTH at most SW x BITS.
A stripe-line whose code would be longer is sent RAW. A stripe-line that is one run to its end has LENGTH 0 and
no payload beats.

Trailer and CRC
~~~~~~~~~~~~~~~

The trailer beat carries the CRC-32 in bits [31:0]. Bits [127:32] are zero when sent and ignored when received.
The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 32'hEDB88320, initial value 32'hFFFFFFFF, final
exclusive-or 32'hFFFFFFFF), computed over the bytes of the header beats and the payload beats, padding
included, in stream order with byte 0 of each beat first and each byte least significant bit first. The CRC of
the ASCII string "123456789" is 32'hCBF43926.

Bands and context resets
~~~~~~~~~~~~~~~~~~~~~~~~

BAND is set for line 0 of every frame and, when RESTART_LINES is not zero, for every line y with
y mod RESTART_LINES = 0. CTXRST is set when BAND is set and when the previous stripe-line of the same stripe
and frame was RAW. The bitstream specification defines what a band start and a context reset do.

Decoder
-------

Receive checks
~~~~~~~~~~~~~~

The decoder accepts beats on the receive port and checks each packet. A packet is discarded when any of these
fails:

* SYNC and VERSION match,
* STRIPE is below LANES, the LANES field equals the build's LANES,
* BITS is 8 to MAX_BITS, WIDTH is a multiple of 8 x LANES with WIDTH / LANES 8 to 480, LINE is below HEIGHT,
* LENGTH is at most SW x BITS, and exactly SW x BITS when RAW is set,
* ``rx_tlast_i`` comes on the beat that LENGTH implies and on no earlier beat,
* the CRC in the trailer equals the CRC computed over the received header and payload.

A packet that fails the CRC check increments CRC_ERRORS and sets IRQ_STATUS.CRC_ERR. A packet that fails any
other check increments HDR_ERRORS and sets IRQ_STATUS.HDR_ERR; when a packet fails both kinds of checks, only
HDR_ERRORS counts. A discarded packet has no other effect. When the header fails its checks the rest of the
packet, up to ``rx_tlast_i``, is taken and dropped.

While the decoder is disabled, ``rx_tready_o`` is high and every packet is taken and dropped without being
counted, except a packet begun while the decoder was enabled (see the decoder's "Stopping" below). While it is
enabled, ``rx_tready_o`` falls after header beat 0 of a packet whose stripe has both of its receive buffers in
use, and stays low until one of them is free. It also falls at the last beat of a packet that is a decoder
frame start (see `Concealment`_) while a packet or a decoded line of the decoder frame four frame starts back is
still in a receive buffer, in a lane or waiting for the write master, and stays low until the last of them has
been decoded and taken by the write master. It never falls for any other reason, and in particular never while
a lane conceals lines.

A lane frees a receive buffer when it has finished the packet in it. A wait therefore lasts while the lane
decodes, or, when the packet it holds would start a third run of owed lines (see `Concealment`_), until the
oldest run has been written behind the decoded lines and the other lanes' concealed lines that the write master
takes first. The memory sets the pace of those writes, so the bound leaves out every cycle in which the memory
holds the write port back: ``axi_awvalid_o`` or ``axi_wvalid_o`` high and not taken, or 8 write bursts waiting
for their responses. Counted in the other cycles, a wait of the receive port lasts at most 2,048 cycles plus 48
cycles for every write burst that the block issues during the wait. A wait at a decoder frame start has the
same bound, because the lanes hold at most two packets each and decode them as for any other wait.

The 2,048 cycles cover two stripe-lines of 480 pixels decoded at two cycles a pixel, the line in progress and
the one the lane holds, and 128 cycles for their starts. The 48 cycles a burst cover 16 beats read at two cycles
a beat, which is the slowest case (32 pixels of the 8-bit container at 16 pixels a cycle), and 16 cycles for the
start of a line and the handshakes. A wait that needs more than this holds the receive port back while the
block's own work has stalled.

Frames and lines
~~~~~~~~~~~~~~~~

Every decoder lane tracks its current frame number, the geometry of that frame and the next line it expects.
An intact packet starts a new frame for its lane when any of these hold:

* its FRAME differs from the lane's current frame,
* its WIDTH, HEIGHT or BITS differ from those of the lane's current frame, whatever its FRAME and LINE,
* its LINE is below the line the lane expects.

Duplicated and reordered packets are outside the link's fault model, so a lower line number or another
geometry can only mean a restarted encoder. An intact packet always carries the build's LANES (see `Receive
checks`_), so LANES cannot change. A lane that starts a new frame expects its line 0. A packet whose LINE is
above the expected line means that the lines between were lost: each of them increments LOST_LINES and sets IRQ_STATUS.LOST. After a lost line, the lane decodes
again from the next packet with BAND set, because the contexts of the lines in between are unknown. When the
packet that reveals the loss has BAND set, decoding resumes with that packet. Packets of that lane up to the
band start are taken and dropped, and each of their lines counts in LOST_LINES.

An intact packet whose payload cannot be decoded (one of the cases that *Frogbit-LS bitstream specification*
lists for a payload not made by a conforming encoder) is a lost line as well. It is not written as decoded, it
counts in LOST_LINES, and the lane decodes again from the next packet with BAND set.

Concealment
~~~~~~~~~~~

Every line of a lane's frame that the lane does not decode is concealed: it is written to the destination as a copy of
the last line that the lane decoded or concealed above it in the same frame, or as zeros when no line of the
frame has been decoded yet, and it increments CONCEALED_LINES and DEC_LINES when its last write response has
returned. This covers lost lines, lines dropped while the lane waits for a band start, malformed lines, and the
rest of a frame when the decoder is stopped (see the decoder's "Stopping" below). A concealed line counts in
LOST_LINES when its lane reports it after the loss is found (see `Counters`_), and in CONCEALED_LINES when it
has been written.

A lane keeps a copy of its last good line and writes the lines it owes in the background, in line order, while
it decodes the next band. Reception never waits on concealment, with one exception: a lane holds at most two
separate runs of owed lines, and a loss that would start a third run waits until the oldest run has been
written. Consecutive losses with no decoded line between them lengthen one run.

When a lane starts a new frame, the lines it still owes for the old frame are not written, so they can never
overwrite lines of the newer frame, and each of them counts in LOST_LINES only. This includes the lines of a
frame that is cut short by a packet of a new frame. A concealed line already taken by the write master, which
can be before its first address is issued, is completed.

The first packet of a new frame in the whole decoder, by arrival order, is the decoder frame start for the
purpose of `Configuration shadowing`_. The DST_* copy is taken at the clock edge after the one that takes
that packet's last beat. Every line of a lane's frame belongs to the decoder frame of the packet that started
that frame in the lane.

The decoder keeps the destination configuration of its last four decoder frames. A decoder frame start ends
the decoder frame four frame starts back if that frame has not ended yet. Every lane still in that frame leaves
it as it would leave it for a new frame of its own: its owed lines that the write master has not taken are
not written, the lines it has not received count in LOST_LINES, and its next packet starts a new frame.

Write-back order
~~~~~~~~~~~~~~~~

Decoded and concealed lines share the write master and each lane's line buffer. Two rules keep both moving:

* the write master starts a decoded line before any concealed line; among lanes of the same kind it takes them
  in round-robin order, one line at a time,
* on a lane's line buffer read port, the write master goes before the lane's own row-above reads while it
  writes a decoded line. While it writes a concealed line it goes first only as long as the lane holds two or
  more row-above words ahead of its decoding. A line concealed as zeros needs no read.

A decoded line therefore waits for at most one concealed line that the write master has begun, a lane's
decoding waits for at most one decoded line of its own, and concealed lines move whenever no decoded line
waits.

The write master reads 16 pixels a cycle from a lane and writes at most one beat a cycle. It reads the next
line from the cycle after the last read of a line, so a stripe-line of 480 pixels takes 30 cycles of its read
port. At 3840 x 2160 pixels, 60 frames per second and 80 MHz, decoded lines take 39% of these cycles in the
16-bit container, which leaves 61%. An outage of half a frame on every lane owes 8,640 stripe-lines of 259,200
beats, which take 19.4% of a frame's cycles, and about 0.5% more goes to the row-above reads that go before
concealed lines. With a memory that takes a beat every cycle the owed lines are therefore written within a third
of a frame after the loss is found, while decoding goes on at full rate. Lines still owed when the lane starts
its next frame are dropped (see `Concealment`_).

Destination memory
~~~~~~~~~~~~~~~~~~

Decoded stripe-line y of stripe s is written at DST_BASE + y x DST_STRIDE, at the x positions of the stripe, in
the container given by DST_FMT, with the layouts of `Source memory`_. The destination configuration of the
line's decoder frame is used (see `Concealment`_). In every container the bits above BITS are written as zero.
DST_FMT must name a container that holds the BITS of the frames received, or what is written is undefined.
Since SW is a multiple of 8, every stripe starts and ends on a byte boundary in every container, and the write
master writes only the stripe's own bytes, with byte strobes where two stripes share a beat. A finished line
increments DEC_LINES when its last write response has returned. A write response other than OKAY increments
WR_ERRORS and sets IRQ_STATUS.AXI_ERR.

Write master
~~~~~~~~~~~~

The write master issues INCR bursts of 1 to 16 beats of 32 bytes on ID 0, at most 8 outstanding, none crossing
a 4 KB boundary. A burst's data is presented no earlier than its address. ``axi_bready_o`` is high whenever the
block is out of reset.

Stopping
~~~~~~~~

Clearing CTRL.DEC_EN makes the receive port drop every following packet. A packet whose header beat 0 was taken
while DEC_EN was set is received and decoded whole, and ``rx_tready_o`` can fall for it after DEC_EN is
cleared. Lines already received are decoded and written. Once the receive port holds no packet, the lines of
each lane's current frame that have not been received are concealed, each lane forgets its frame, and
STATUS.DEC_BUSY falls when the last write response has returned. Each of these lines counts in LOST_LINES,
CONCEALED_LINES and DEC_LINES, like any concealed line. The decoder therefore reaches idle even when the link
has gone quiet in mid-frame. After DEC_EN is set again every lane that has acted on the stop starts a new frame
with its next packet. A lane that has not acted on the stop when DEC_EN is set again keeps its frame. The packet
that starts a lane's new frame is a decoder frame start if no decoder frame start has come since the lane acted
on the stop (see `Concealment`_).

Rate control and NEAR
---------------------

Every stripe-line is coded with a NEAR of 0 to 15, carried in its header. A stripe whose bit is set in
NEAR.LOCK is always coded at NEAR 0. With RATE.ENABLE clear, every other stripe is coded at NEAR.CEILING.

Each stripe keeps a virtual buffer V of bits and a current NEAR, both cleared when the encoder is enabled from
idle and kept from frame to frame. When a stripe-line has been coded, V grows by its payload length (SW x BITS
for a raw line) and shrinks by BUDGET.BITS_PER_STRIPE_LINE, and it never goes below zero. V counts every line of
the stripe, locked or not, and the current NEAR is held through lines coded while the stripe is locked or
RATE.ENABLE is clear. With RATE.ENABLE set, when the lane of an unlocked stripe starts its next line, its NEAR
is chosen from V and from the number of beats waiting in the lane's packet store, as they stand at that
moment:

* one step up when V is above RATE_THRESH.UPPER or the beats waiting are more than RATE.WATERMARK,
* else one step down when V is below RATE_THRESH.LOWER and the beats waiting are fewer than RATE.WATERMARK,
* else unchanged,

and then limited to NEAR.CEILING. The NEAR therefore never exceeds the ceiling and moves by at most one step
from one line of a stripe to the next, except that a ceiling lowered below the current NEAR applies at once. A
lane may start a line before the previous line's length has been added to V, so the sequence of NEAR values
depends on the timing of the memory and the stream, and the header of each packet is the record of it.

Configuration shadowing
-----------------------

The configuration registers are written by software at any time. The encoder copies FRAME_SIZE, FRAME_FMT,
SRC_*, NEAR, BUDGET, RATE, RATE_THRESH and THRESH_* into one of two applied copies at each encoder frame start,
selected by the frame number's bit 0, and every line of that frame is coded with that copy. The frame number
starts again at 0 only when the encoder is idle, so a frame still being coded keeps its copy. The decoder copies
DST_* at each decoder frame start into the next of four applied copies in turn, and every line is written with
the copy of its decoder frame. The tail of one frame and the head of the next therefore each see their own
configuration, also when lanes are several frames apart. The encoder frame start is the second clock edge after
the edge that takes the frame's ``frame_start_i`` pulse, or, for a frame credited while the one before was being
fetched, the edge after the last read burst of the frame before has been issued. A register write in the same
cycle as the frame start that applies it is applied with its new value.

Interrupt
---------

``irq_o`` is high while any bit of IRQ_STATUS is set whose IRQ_ENABLE bit is set. IRQ_STATUS bits are set by
events and cleared by writing ones. ENC_FRAME is set when the last packet of an encoder frame has been sent.
A decoder frame ends when every lane has finished it, that is, has written its last line (decoded or concealed)
or has left the frame for a newer one, whether or not it received any packet of it. A lane that receives no
packet of a frame writes and counts none of that frame's lines. A decoder frame that has not ended by the
decoder frame start four frame starts later ends then (see `Concealment`_). DEC_FRAME is set and DEC_FRAMES
counts one at that moment, once per frame.

Three-component color
---------------------

A build with COLOR set also codes frames of three components of the same WIDTH, HEIGHT and BITS, such as RGB
or YCbCr. FRAME_FMT.MODE selects the kind of frame at every encoder frame start:

====  ==========================================================================================
MODE  Frame
====  ==========================================================================================
0     Grayscale, as the sections above specify
1     Three components, each coded on its own
2     Three components, with components 1 and 2 coded against component 0 (the color transform)
3     Invalid
====  ==========================================================================================

With the transform, component 0 is the base that the other two are predicted from, so software places green in
component 0 of an RGB source. *Frogbit-LS bitstream specification* defines the coding of both color modes. A
grayscale frame behaves in every build exactly as the sections above specify. It reads and writes plane 0 only,
and its packets are grayscale packets, bit for bit.

A component-line is the SW samples of one component in one stripe-line. In a color frame every rule of the
sections above that speaks of a stripe-line or a line holds for each component-line, except where this section
says otherwise.

Planes
~~~~~~

A color frame is held in memory as three planes, one for each component. The three planes of one side share
its stride and its container, and each has its own base. Line y of component k starts at the byte address
SRC_BASEk + y x SRC_STRIDE in the source and DST_BASEk + y x DST_STRIDE in the destination, with the layouts
of `Source memory`_. The base of plane 0 is SRC_BASE_LO and SRC_BASE_HI (DST_BASE_LO and DST_BASE_HI), and the
bases of planes 1 and 2 are held in SRC_BASE1_*, SRC_BASE2_*, DST_BASE1_* and DST_BASE2_*. The block does not
check that planes are apart.

In a color frame a ``lines_ready_i`` pulse announces that line y has landed in all three planes, and it is one
credit for all three. The read master fetches the component-lines of each stripe in coding order, component 0
first, with the burst rules of `Read master`_.

Coding and transmit order
~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane codes a stripe-line as three component-lines in turn, component 0, then 1, then 2, and every
component-line is one packet with its own LENGTH, RAW flag and CRC. A component-line whose code would be longer
than SW x BITS is sent raw, whatever the other two component-lines of its stripe-line are.

Packets leave the transmit port in the order line, then component, then stripe: component 0 of line y from
stripes 0 to LANES-1, then component 1 of line y from stripes 0 to LANES-1, then component 2, then line y + 1.
ENC_FRAME is set when component 2 of the frame's last line has been sent from every stripe.

Color packets
~~~~~~~~~~~~~

A color packet has the format of `Packets`_ with these fields set differently:

==========  =========  =============================================================================
Beat, bits  Field      Value in a color packet
==========  =========  =============================================================================
0 [19:16]   VERSION    2
0 [23:20]   NEAR       The NEAR of the stripe-line, the same in its three packets
0 [55]      RAW        The payload holds this component-line's reconstructed samples uncoded
0 [56]      BAND       Set in all three packets of a band's first line
0 [57]      CTXRST     Set when BAND is set, and when the previous component-line of the same stripe and
                       frame in coding order was RAW
0 [59:58]   COMP       Component index k, 0 to 2
0 [61:60]   MODE       The frame's MODE, 1 or 2
1 [111:96]  P0         The component-line's own first source sample when BAND is set, else 0
==========  =========  =============================================================================

The previous component-line of component 0 is component 2 of the line above. LINE, STRIPE, FRAME, LENGTH, the
geometry and the thresholds have their grayscale meaning. Grayscale packets keep VERSION 1, with COMP and MODE
sent as zero. A decoder of the first format takes a color packet as a bad header.

Receive checks for color packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A build with COLOR set takes VERSION 1 and VERSION 2. A VERSION 2 packet is discarded as a bad header unless
COMP is at most 2 and MODE is 1 or 2, and all the checks of `Receive checks`_ apply to it as well. In a VERSION
1 packet bits [61:58] of beat 0 are reserved, and the packet is a grayscale packet whatever they hold.

A build with COLOR 0 takes VERSION 1 only. A VERSION 2 packet fails its VERSION check there, increments
HDR_ERRORS, sets IRQ_STATUS.HDR_ERR and is taken and dropped up to ``rx_tlast_i``. It has no other effect.

Decoder order, loss and concealment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane's current frame also has a mode, which is the MODE of a color packet and 0 for a grayscale packet. Each
lane expects the component-lines of a color frame in coding order: (y, 0), (y, 1), (y, 2), then (y + 1, 0).
The rules of `Frames and lines`_ hold with these changes:

* an intact packet whose MODE differs from that of the lane's current frame starts a new frame, as one with
  another WIDTH, HEIGHT or BITS does,
* an intact packet whose (LINE, COMP) comes before the component-line that the lane expects, in coding order,
  starts a new frame, which expects component 0 of line 0. This takes the place of the rule on LINE alone,
* an intact packet that comes after the expected component-line means that the component-lines between, in
  coding order, were lost. Each of them increments LOST_LINES and sets IRQ_STATUS.LOST.

After a loss the lane decodes again from the next intact band start, which in a color frame is a packet with
BAND set and COMP 0. A packet with BAND set and COMP 1 or 2 is not a band start for this purpose. When the
packet that reveals the loss is a band start, the lane decodes it at once. Packets of that lane up to the band
start are taken and dropped, and each of their component-lines counts in LOST_LINES. A color packet whose
payload cannot be decoded is a lost component-line in the same way.

Every component-line that a lane does not decode is concealed. It is written to its own plane as a copy of the
last row of the same component that the lane decoded or concealed above it in the same frame, or as zeros when
there is none, and it counts in CONCEALED_LINES and DEC_LINES when its last write response has returned. When
the decoder is stopped, each component-line of a lane's current frame that has not been received is concealed
and counted in the same way. The lane writes owed component-lines in the background, as `Concealment`_
describes for lines, so one loss damages at most the rest of one band.

Decoded component-line k of line y is written at DST_BASEk + y x DST_STRIDE, at the x positions of the stripe,
with the destination configuration of its decoder frame. DEC_FRAME is set when every lane has finished
the frame, that is, has written component 2 of its last line or has left the frame for a newer one.

Rate control in color frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three component-lines of a stripe-line share one NEAR. With RATE.ENABLE set, a lane chooses it from V and
the beats waiting in its packet store, by the rules of `Rate control and NEAR`_, when it starts component 0 of
the stripe-line, and components 1 and 2 use the same NEAR. NEAR therefore changes only between stripe-lines.
When a component-line has been coded, V grows by its payload length (SW x BITS for a raw component-line) and
shrinks by BUDGET.BITS_PER_STRIPE_LINE, and it never goes below zero. BUDGET is therefore a number of bits for
each component-line, and a stripe-line drains three budgets. NEAR.LOCK and NEAR.CEILING apply to all three
components of a stripe.

Shadowing and counters in color frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

MODE and the plane bases are shadowed like every other field. The encoder copies MODE and SRC_BASE1_* and
SRC_BASE2_* at its frame start, and the decoder copies DST_BASE1_* and DST_BASE2_* at a decoder frame start.
The decoder takes the mode of each frame from its packets and not from a register. A packet that starts a new
frame for its lane by one of the rules of `Decoder order, loss and concealment`_, a change of MODE included, is a
decoder frame start when it is the first packet of that frame in the whole decoder.

ENC_LINES, DEC_LINES, RAW_LINES, LOST_LINES and CONCEALED_LINES count one for each component-line, so a color
frame of H lines sends 3 x H x LANES packets. The context store check of `Context store`_ holds at the end of
every band in color frames as well, with the one store that a lane uses for all three components.

Registers
---------

.. include:: registers.rst

Where requests meet
-------------------

Each case names the test that shows its outcome, as *Frogbit-LS verification* lists them.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Outcome
     - Test
   * - Counter event in the same cycle as a write to that counter
     - The counter is cleared and the event is lost
     - unit test ``csr``
   * - IRQ event in the same cycle as a write of one to its IRQ_STATUS bit
     - The bit stays set
     - unit test ``csr``
   * - Register write in the cycle of a frame start
     - The new value is applied to the copy
     - unit test ``csr``
   * - Configuration error in the cycle of a CTRL write
     - The error wins. CTRL.ENC_EN ends at 0 and STATUS.ENC_CFG_ERR is set
     - unit test ``csr``
   * - ``lines_ready_i`` pulse while in reset
     - Lost
     - ``pulse_lost_in_reset``
   * - ``frame_start_i`` pulse before the current frame's HEIGHT pulses
     - A sync error (see `Source sideband`_). The current frame, the one whose pulses are arriving, is
       finished with its missing lines taken as ready, and this pulse and every later one are discarded until
       the current frame's last line has been fetched
     - ``early_frame_start``, ``missing_pulse``, ``source_ahead_early_k*``, unit test ``rdma``
   * - ``frame_start_i`` pulse after the current frame's HEIGHT pulses, before its last line is fetched
     - Credited like any pulse, so the next frame starts when the current one has been fetched. Up to three
       frames wait in this way, each fetched in turn
     - ``loopback_overlay_ramp_s64_b8`` (two frames, every line ready at once), ``source_ahead_three_frames``,
       unit test ``rdma``
   * - ``frame_start_i`` pulse with three frames credited ahead of the frame being fetched
     - A sync error. The three frames are fetched, and pulses are discarded until the last of them has been
       fetched
     - unit test ``rdma``
   * - CTRL.ENC_EN written in the cycle of a ``frame_start_i`` pulse
     - A write that sets ENC_EN misses that frame. A write that clears it stops the encoder before that frame
     - none
   * - CTRL.ENC_EN cleared and set again while STATUS.ENC_BUSY is set
     - The frame in progress continues, and the next frame takes the next frame number, so the two frames
       hold different configuration copies, and V and NEAR are kept. Only an enable from idle starts again at
       frame number 0
     - ``encoder_reenable``, ``encoder_reenable_reads_done_*``, ``rate_reenable_*``, unit tests ``csr`` and
       ``rdma``
   * - CTRL.DEC_EN cleared and set again while lanes still hold their frame
     - A lane that has not acted on the stop keeps its frame, and no decoder frame start is made for it. The
       next packet of a lane that has acted on the stop is a decoder frame start if none has come since
     - ``dec_en_toggle_keeps_frame_*``, ``stop_and_resume``, unit test ``rxparse``
   * - Several lanes finish lines in the same cycle
     - The order of their writes to memory is free, and each line is complete when its last write response
       returns
     - ``decode_*``, every line checked pixel by pixel
   * - The write response of a frame's last line returns after that frame has ended at a later decoder frame
       start, however many decoder frame starts have passed
     - The response ends no frame. DEC_FRAMES and DEC_FRAME count the old frame once, at the frame start that
       ended it, and a newer frame ends only by its own lanes
     - ``late_write_responses_*``, ``color_late_write_responses_l1``
   * - Encoder and decoder access the same memory
     - The block does not order reads against writes, so software keeps source and destination frames apart
     - ``loopback_*``, which keep them apart
   * - Packets for one stripe arrive back to back
     - Taken in arrival order, and the second waits in the other receive buffer
     - ``decode_*`` (every packet queued at once)
   * - A packet that would start a lane's third run of owed lines, with both receive buffers of that lane in use
     - The receive port waits until the oldest run has been written, within the bound of `Receive checks`_
     - ``rx_wait_third_run``, ``loss_three_runs``
   * - Decoded and concealed lines ready together
     - The decoded line is written first (see `Write-back order`_)
     - ``conceal_meets_decode``
   * - A lane starts a new frame while a concealed line of the old frame is being written
     - That line is completed. The rest of the old frame's owed lines are not written and count in LOST_LINES
       only
     - ``owed_at_new_frame``
   * - Two frames with the same FRAME back to back, DST_BASE written between them, lines of the first still
       to write when the second starts
     - Each frame's lines are written with the destination of its own decoder frame
     - ``dst_same_frame_twice_l8``, ``dst_same_frame_twice_l1``
   * - A lane owes lines of a frame while the other lanes start a frame two frame starts later
     - No owed line is written at the newer frame's destination. The lane drops them when it starts a newer
       frame
     - ``dst_lane_two_frames_behind``
   * - Lanes receive no packet of some frames, and more than four decoder frames are in flight
     - A lane that starts a newer frame has finished every older one, and each frame ends once. A decoder
       frame start that takes the copy of a frame still in the decoder waits at its last beat (see `Receive
       checks`_) and ends that frame
     - ``dec_frames_even_numbers``, ``dst_reuse_wait_decoding``, ``dst_reuse_drop_owed``,
       ``dst_reuse_idle_lane``
   * - A component-line turns raw on its last code, and the lane's next component-line is ready to start
     - The next component-line is coded only after the reset that the raw component-line causes, and its CTXRST
       is set
     - ``color_raw_last_code``
   * - One component-line of a stripe-line is raw and the other two are coded
     - Only that packet is raw. The component-line after it begins with a context reset
     - ``color_raw_one_component``, ``color_checker_raw``
   * - A component-0 packet is lost in the last line of a band, under the transform
     - The rest of the band is concealed, and the next band decodes exactly, since a band's first line reads
       no row of an earlier band in any component
     - ``color_loss_c0_band_end``
   * - The last component-line of a band is lost
     - The loss is found at component 0 of the next band, which is decoded at once. The owed component-line is
       written in the background and counted in LOST_LINES and CONCEALED_LINES
     - ``color_loss_c2_band_end``
   * - A component-1 packet is lost
     - Components 1 and 2 of that line and every later component-line up to the next band start are
       concealed, each from its own component
     - ``color_loss_c1``
   * - NEAR changes between two stripe-lines under the transform
     - All three packets of a stripe-line carry the same NEAR, and the contexts carry over
     - ``color_near_change_xform``
   * - A run of component 2 reaches the stripe edge
     - The run is not coded, as in grayscale
     - ``color_run_edge_c2``
   * - A prediction under the transform leaves 0 to MAXVAL
     - It is clamped in the sample's own values
     - ``color_clamp_b8``, ``color_clamp_b16``, ``color_edges_l1``, ``color_edges_l8``
   * - Grayscale, color and grayscale frames back to back
     - Every MODE change starts a new frame in each decoder lane, and each frame uses its own planes
     - ``color_gray_mix``
   * - A color FRAME in a build with COLOR 0, and a color packet sent to that build
     - The encoder stops on a configuration error. The packet is discarded and counted in HDR_ERRORS
     - ``color0_refuses``
   * - Reset in the middle of a color frame
     - As for a grayscale frame, and the next color frame is coded and decoded exactly
     - ``color_reset_mid``

Context store
-------------

Each encoder and each decoder lane keeps its contexts in a store of 9 banks of 41 rows, numbered as the
bitstream specification defines. At the end of every band the encoder's and the decoder's store of the same
stripe hold the same values, which the testbench checks.
