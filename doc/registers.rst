The registers sit in a 4 KB APB4 address space. Every access is a 32-bit word access. Bits [1:0] of the
address and the write strobes are ignored, and every access completes with zero wait states. An access to an
offset that is not in the map below completes with ``pslverr_o`` high: a read then returns zero and a write
changes nothing. A write to a read-only register is ignored and completes without an error. Reserved bits
read as zero and ignore writes.

Register map
~~~~~~~~~~~~

===========  =================  ======  ===============  ====================================================
Offset       Name               Access  Reset value      Contents
===========  =================  ======  ===============  ====================================================
0x000        ID                 RO      0x46424C53       Block identifier ("FBLS")
0x004        BUILD              RO      see below        Build parameters and format version
0x008        CTRL               RW      0x00000000       Encoder and decoder enables
0x00C        STATUS             RO      0x0000000C       Busy, idle and configuration error
0x010        IRQ_STATUS         W1C     0x00000000       Interrupt sources
0x014        IRQ_ENABLE         RW      0x00000000       Interrupt enables
0x020        FRAME_SIZE         RW      0x00000000       Encoder frame width and height
0x024        FRAME_FMT          RW      0x00000000       Encoder bits per pixel and mode
0x030        SRC_BASE_LO        RW      0x00000000       Source frame base, bits [31:0]
0x034        SRC_BASE_HI        RW      0x00000000       Source frame base, bits [ADDR_W-1:32]
0x038        SRC_STRIDE         RW      0x00000000       Source line stride in bytes
0x03C        SRC_FMT            RW      0x00000000       Source container
0x040        DST_BASE_LO        RW      0x00000000       Destination frame base, bits [31:0]
0x044        DST_BASE_HI        RW      0x00000000       Destination frame base, bits [ADDR_W-1:32]
0x048        DST_STRIDE         RW      0x00000000       Destination line stride in bytes
0x04C        DST_FMT            RW      0x00000000       Destination container
0x050        NEAR               RW      0x00000000       NEAR ceiling and lock mask
0x054        BUDGET             RW      0x00000000       Bit budget and band length
0x058        RATE               RW      0x00000000       Rate control enable and watermark
0x05C        RATE_THRESH        RW      0x00000000       Rate control thresholds
0x060        THRESH_A           RW      0x00000000       Gradient thresholds T1 and T2
0x064        THRESH_B           RW      0x00000000       Gradient threshold T3
0x080        ENC_LINES          CNT     0x00000000       Stripe-lines sent by the encoder
0x084        DEC_LINES          CNT     0x00000000       Stripe-lines written by the decoder
0x088        ENC_FRAMES         CNT     0x00000000       Frames sent by the encoder
0x08C        DEC_FRAMES         CNT     0x00000000       Frames finished by every decoder lane
0x090        RAW_LINES          CNT     0x00000000       Stripe-lines coded raw, counted at the lane's raw
                                                         decision
0x094        CRC_ERRORS         CNT     0x00000000       Received packets with a bad CRC
0x098        HDR_ERRORS         CNT     0x00000000       Received packets with a bad header or length
0x09C        LOST_LINES         CNT     0x00000000       Stripe-lines lost on the link
0x0A0        CONCEALED_LINES    CNT     0x00000000       Stripe-lines concealed by the decoder
0x0A4        RD_ERRORS          CNT     0x00000000       Read bursts with an error response
0x0A8        WR_ERRORS          CNT     0x00000000       Write bursts with an error response
0x0AC        SYNC_ERRORS        CNT     0x00000000       Sync errors on the source sideband
0x0B0        NEAR_MAX_SEEN      CNT     0x00000000       Largest NEAR of a received packet
0x0C0        SRC_BASE1_LO       RW      0x00000000       Source plane 1 base, bits [31:0]
0x0C4        SRC_BASE1_HI       RW      0x00000000       Source plane 1 base, bits [ADDR_W-1:32]
0x0C8        SRC_BASE2_LO       RW      0x00000000       Source plane 2 base, bits [31:0]
0x0CC        SRC_BASE2_HI       RW      0x00000000       Source plane 2 base, bits [ADDR_W-1:32]
0x0D0        DST_BASE1_LO       RW      0x00000000       Destination plane 1 base, bits [31:0]
0x0D4        DST_BASE1_HI       RW      0x00000000       Destination plane 1 base, bits [ADDR_W-1:32]
0x0D8        DST_BASE2_LO       RW      0x00000000       Destination plane 2 base, bits [31:0]
0x0DC        DST_BASE2_HI       RW      0x00000000       Destination plane 2 base, bits [ADDR_W-1:32]
===========  =================  ======  ===============  ====================================================

RO registers ignore writes. RW registers read back what was written, except for bits that the field tables
mark as reading zero. W1C bits are cleared by writing one and are unchanged by writing zero. A CNT register is
read-only and is cleared to zero by a write of any value.

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ============  =======  ================================================================
Register and bits     Field         Access   Meaning
====================  ============  =======  ================================================================
BUILD [3:0]           LANES         RO       The LANES parameter
BUILD [4]             COLOR         RO       The COLOR parameter
BUILD [12:8]          MAX_BITS      RO       The MAX_BITS parameter
BUILD [23:16]         ADDR_W        RO       The ADDR_W parameter
BUILD [31:24]         VERSION       RO       Format version of grayscale packets, 1
CTRL [0]              ENC_EN        RW       Encoder enable
CTRL [1]              DEC_EN        RW       Decoder enable
STATUS [0]            ENC_BUSY      RO       A frame in progress, packets to send or reads outstanding
STATUS [1]            DEC_BUSY      RO       The decoder has lines in progress or transfers outstanding
STATUS [2]            ENC_IDLE      RO       ENC_EN and ENC_BUSY are both clear
STATUS [3]            DEC_IDLE      RO       DEC_EN and DEC_BUSY are both clear
STATUS [4]            ENC_CFG_ERR   RO       The encoder stopped on an invalid configuration
====================  ============  =======  ================================================================

The default build (LANES 8, COLOR 1, MAX_BITS 16, ADDR_W 32) reads 0x01201018 from BUILD. VERSION stays 1
in every build, and a build with COLOR set sends color packets with version 2.

Writing CTRL.ENC_EN from 0 to 1 enables the encoder. When STATUS.ENC_BUSY is clear in the cycle of the write,
this is an enable from idle: the encoder waits for the next frame start on the source sideband, numbers that
frame 0 and clears the rate control state (see `Rate control and NEAR`_). Clearing ENC_EN stops the encoder at
the next frame boundary, as the encoder's "Stopping" describes. Setting it again while
STATUS.ENC_BUSY is still set lets the frame in progress continue, the next frame takes the next frame number,
and the rate control state is kept.
Setting CTRL.DEC_EN starts the decoder with the next packet. Clearing it makes the receive port drop further
packets, and each lane finishes its frame by concealing the lines it has not received, as *Frogbit-LS interface
specification*, section "Stopping", describes for the decoder. When the encoder finds an invalid configuration at a frame
start it clears CTRL.ENC_EN and sets STATUS.ENC_CFG_ERR and IRQ_STATUS.CFG_ERR. STATUS.ENC_CFG_ERR stays set until
software writes CTRL with ENC_EN set. If the configuration error arrives in the same cycle as a CTRL write,
the error wins: ENC_EN is cleared and STATUS.ENC_CFG_ERR is set.

Interrupts
~~~~~~~~~~

IRQ_STATUS and IRQ_ENABLE have the same bits. ``irq_o`` is high while any bit is set in both.

=====  ==========  ===================================================================================
Bit    Name        Set by
=====  ==========  ===================================================================================
0      ENC_FRAME   The last packet of an encoder frame has been sent
1      DEC_FRAME   Every decoder lane has finished a frame (see `Interrupt`_)
2      CRC_ERR     A received packet was discarded for its CRC
3      LOST        A stripe-line was lost on the link, found malformed, or concealed
4      AXI_ERR     A read or write burst returned an error response
5      CFG_ERR     The encoder stopped on an invalid configuration
6      SYNC_ERR    A frame start on the source sideband was a sync error (see `Source sideband`_)
7      HDR_ERR     A received packet was discarded for its header or its length
=====  ==========  ===================================================================================

An event that sets a bit in the same cycle as a write of one to that bit leaves the bit set, so no event is
lost by clearing its bit.

Configuration
~~~~~~~~~~~~~

===========================  ==========  ==============================================================
Register and bits            Field       Meaning
===========================  ==========  ==============================================================
FRAME_SIZE [12:0]            WIDTH       Frame width W in pixels
FRAME_SIZE [27:16]           HEIGHT      Frame height H in lines
FRAME_FMT [4:0]              BITS        Bits per pixel B, 8 to MAX_BITS
FRAME_FMT [9:8]              MODE        0: grayscale, 1: three components, 2: three components with the
                                         color transform, 3: invalid
SRC_BASE_LO [31:5]           BASE        Byte address of line 0, bits [4:0] read as zero
SRC_BASE_HI [ADDR_W-33:0]    BASE        Upper address bits where ADDR_W is above 32, else reads zero
SRC_STRIDE [31:5]            STRIDE      Byte distance between lines, bits [4:0] read as zero
SRC_FMT [1:0]                CONTAINER   0: 8-bit, 1: packed 10-bit, 2: packed 12-bit, 3: 16-bit
SRC_BASE1_*, SRC_BASE2_*     BASE        Byte address of line 0 of planes 1 and 2, with the fields of
                                         SRC_BASE_LO and SRC_BASE_HI
DST_*                        as SRC_*    The same fields for the destination frame
NEAR [3:0]                   CEILING     Largest NEAR of an unlocked stripe
NEAR [15:8]                  LOCK        One bit per stripe, a set bit keeps the stripe at NEAR 0. Bits
                                         of stripes at or above LANES read as zero
BUDGET [15:0]                BITS        Payload bits per stripe-line that rate control aims at
BUDGET [23:16]               RESTART     Lines per band, 0 for one band per frame
RATE [0]                     ENABLE      Rate control enable
RATE [15:8]                  WATERMARK   Packet store occupancy, in beats, that forces NEAR up
RATE_THRESH [15:0]           LOWER       Virtual buffer level, in bits, below which NEAR may fall
RATE_THRESH [31:16]          UPPER       Virtual buffer level, in bits, above which NEAR rises
THRESH_A [15:0]              T1          Gradient threshold T1, 0 selects the default
THRESH_A [31:16]             T2          Gradient threshold T2, 0 selects the default
THRESH_B [15:0]              T3          Gradient threshold T3, 0 selects the default
===========================  ==========  ==============================================================

Software must program T1 <= T2 <= T3 <= 2^B - 1 when it sets them. The default for a zero threshold
register is taken for the BITS value of the same frame, as the bitstream specification defines it.

The configuration registers are shadows. The encoder uses two applied copies of them, one for each frame
parity, as described in `Configuration shadowing`_. At an encoder frame start the encoder fields
(FRAME_SIZE, FRAME_FMT, SRC_*, NEAR, BUDGET, RATE, RATE_THRESH, THRESH_*) are copied into the copy of that
frame's parity, with zero thresholds already replaced by their defaults. At a decoder frame start the DST_*
fields are copied into the next of four decoder copies, in turn. MODE is part of FRAME_FMT, and the plane bases SRC_BASE1_* and SRC_BASE2_* are
among the SRC_* fields, as DST_BASE1_* and DST_BASE2_* are among the DST_* fields, so they are copied with them. A register write in the cycle of a frame start is copied with its new value. The
validity of the encoder configuration is checked on the same values.

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. RAW_LINES and LOST_LINES can count several
stripe-lines in one cycle, one for each lane that reports one. A lane reports its lost lines one a cycle from
the moment the loss is found, so LOST_LINES can lag a large loss, and the DEC_FRAME of a frame cut short, by
one cycle a line. NEAR_MAX_SEEN holds the largest NEAR, in bits [3:0], of the packets that the receive parser
has committed since it was last cleared. A write to a counter in the same cycle as an event that it counts
clears the counter, and that event is not counted.

In a color frame every component-line is one packet, and ENC_LINES, DEC_LINES, RAW_LINES, LOST_LINES and
CONCEALED_LINES count component-lines, three for each stripe-line. ENC_FRAMES and DEC_FRAMES count frames in
every mode.

Builds without color
~~~~~~~~~~~~~~~~~~~~

A build with COLOR 0 has no plane registers: offsets 0x0C0 to 0x0DC are unmapped and complete with
``pslverr_o`` high, as any other unmapped offset does. FRAME_FMT.MODE is still a read-write field, and the
encoder refuses a MODE other than 0 at its frame start as an invalid configuration. BUILD.COLOR reads 0.
