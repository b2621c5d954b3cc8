Frogbit-LS verification
=======================

The block is tested at its ports. One module-based SystemVerilog testbench drives ``fb_top`` through bus
functional models, compares every packet and every decoded pixel with the reference model, and measures the
targets. The tests are written from *Frogbit-LS interface specification* and *Frogbit-LS bitstream
specification* alone. Expected values come from the reference model, never from the design.

Testbench
---------

``tb_top`` instantiates ``fb_top`` with LANES and MAX_BITS taken from the defines ``TB_LANES`` and
``TB_MAX_BITS``, so one build serves every test of one configuration. A simulation runs one test, chosen by
``+test=NAME``, and ends with one line ``PASS NAME`` or ``FAIL NAME``. Every model counts its findings in one
error count, and any finding fails the test. A failed concurrent assertion, a simulator error or a missing
closing line also fails it.

The models share the block's reset, as an AXI interconnect shares ``ARESETn``, so a reset drops their
outstanding transfers as well. All of them drive on the falling clock edge or from clocked processes, so the
testbench behaves the same in the simulator of record and in Verilator.

===================  ======================================================================================
Model                Behaviour and checks
===================  ======================================================================================
fb_apb_master        Tasks ``apb_write``, ``apb_read`` and ``apb_check``. Every transfer checks PSLVERR
                     against the expected value and counts wait states.
fb_axi_mem           Sparse memory behind one AXI4 read slave and one write slave, 256 bits wide. Latency
                     per burst is drawn from a range (20 to 100 cycles by default). ARREADY, AWREADY and
                     WREADY are random, up to 16 bursts can be outstanding on each side, write data may
                     come before its address, and responses return in order. Address windows answer with
                     SLVERR or DECERR on request. It checks that no burst crosses 4 KB, that bursts are
                     INCR of 32-byte beats at aligned addresses, that WLAST marks the last beat, and that
                     every request is held stable until it is taken. It logs every write response for
                     the latency measurements. A test can hold every write response back until it lets
                     them go.
fb_lines_pacer       ``lines_ready`` pulses with ``frame_start`` on line 0, every line at once or one line
                     every N cycles. A pulse can be left out.
fb_stream_sink       Takes transmit beats into packets with random TREADY stalls, checks that TDATA and
                     TLAST are stable while stalled and that TVALID is low in reset.
fb_stream_source     Sends packets on the receive port with random TVALID gaps. On request it drops whole
                     packets, inverts single bits, cuts a packet short with an early TLAST, runs a packet
                     past its end with copies of its trailer beat, and paces packets at one line of LANES
                     packets every N cycles, a dropped packet keeping its slot.
loopback             The sink passes each transmit beat to the source, through a queue of 256 beats that
                     stalls the transmit port when full.
fb_watchdog          Fails a test that makes no progress on any port for a set number of cycles.
fb_rate_monitor      Follows the APB writes and the transmit port and checks the NEAR of every packet
                     against the rate control rules, described in `Rate control checks`_.
===================  ======================================================================================

Every bound checker in ``dv/checkers`` is compiled into the top-level testbench as well as into its unit's test
(``dv/tb/tb_top.f``), so the assertions on every internal handshake, FIFO and invariant run in every top-level
test. The checkers that require idle outputs in reset check them from the second clock edge of a reset,
because Verilator, started from a random state, applies the asynchronous reset of the internal net only at the
first edge.

Source frames are written into memory in the container under test. Bits above BITS in a container and the
bytes between the end of a line and the stride are filled with random values, which the block must ignore.
The destination frame is read back from the memory model, which also records which bytes the block wrote.

Test flow
---------

``dv/tests/cases/gen_frames.py`` makes the test frames with NumPy at build time, each from a seed derived from
its name. The classes are overlay text and vector graphics (white on black and over a ramp), flat fills,
horizontal and vertical ramps, full-range and low-amplitude noise, phantoms, checkerboards, and directed
frames: runs that end exactly at the stripe edge or one pixel before it, quiet texture with spikes whose codes
need the length-limited escape at 16 bits, a checkerboard of 0 and half scale that sends every line raw, and
smooth lines with raw lines between them. Each class exists at 8, 10, 12 and 16 bits in full-width frames
(3840 x 64) and in small frames (32, 64, 128 and 960 pixels wide, 16 lines). A test can also ask for a frame of
any class at any width, height and depth, which is written under a name that gives all four and the lane
count, and seeded from that name in the same way.

``dv/tests/run_tests.py`` holds the test list. For each test it writes the model configuration, runs the
reference model on the frame, applies the link faults of the test to the model's packets and decodes them with
the model where the test has faults, then runs the simulator with the files and the test's seed. The stream
source applies the same faults by packet index, so the device sees the stream that the model decoded. From the
model's decode the script builds the destination as it must stand after the run, a later frame overwriting an
earlier one line by line, and the state of each stripe-line in it: decoded in the last frame, concealed, left
from an earlier frame, or never written. It passes the model's counters on as the expected register values. A
``decode_loss`` test sends a packet file to the receive port instead of running the encoder. Its stream can be
built from pieces of frames that the model codes with chosen frame numbers, and it can end early, after which the
decoder is disabled and the model conceals the rest of each lane's frame (``fbref decode --stop``). A color
``decode_loss`` test takes the model's packets of one color frame, with losses, shortened payloads and an early
end, but no pieces of other frames. A
``decode_frames`` test sends a stream of frames that may differ in WIDTH, HEIGHT and BITS, each with destination
settings of its own. Before each frame's packets the testbench waits until the writes have settled, reads
DEC_LINES, LOST_LINES, CONCEALED_LINES and DEC_FRAMES against the model's decode of the packets sent so far,
checks the frame before and programs the next destination. At the end it checks the counters and every frame in
its own geometry against the model's decode of the whole stream, and that no byte was written outside the frames'
lines. A rate test may send a sequence of different frames of one size, and the testbench stores each of them in
memory once the packets of the one before have been sent. For the monitor tests the model codes the frame with a
NEAR pattern of 0 to the ceiling and decodes its own packets, with the test's faults applied, to give the
expected frame and status. The script prints one line per test and closes with ``N passed, N failed``. A failure
listed in ``dv/known_failures.txt`` with a reason is reported but does not fail the run. Any other failure, or a
test that could not run, listed or not, does. ``--group quick`` is the per-landing set, ``--group perf`` measures the targets,
``--group random`` holds the random tests that are not in the quick group, ``--sim verilator`` runs the same
tests in Verilator, and ``--only`` takes test names as regular expressions. ``make test-random`` runs every
random test (``--group all --only 'random_[0-9]+'``). ``make sim-selftest`` runs the models against each other
without the design.

Random tests
~~~~~~~~~~~~

Each test ``random_N`` draws its whole setting from the seed N, which is also the simulator's seed, and the
runner prints the setting as a ``NOTE random_N seed N:`` line before the tests start. Seeds 1 to 100 make up
the set, and seeds 1 to 8 also run in the quick group. Every draw stays within the limits of *Frogbit-LS
interface specification*, so no draw is refused or skipped.

==========================  ===================================================================================
Setting                     Drawn from
==========================  ===================================================================================
Build                       LANES 1, 2, 4 or 8, MAX_BITS 8 to 16
Frame                       Any class of the generator, BITS 8 to MAX_BITS. SW a multiple of 8 from 8 to 480,
                            W = SW x LANES, H 8 to 40 lines, cut to 40,000 pixels but never below 8 lines. One
                            draw in ten is at most 64 pixels wide and 256 to 600 lines high, so line numbers pass
                            255 and bands run long.
Containers                  Source and destination each from the containers that hold BITS bits
NEAR                        Ceiling 0 (three draws in ten) or 1 to 15, any lock mask of LANES bits
RESTART_LINES               0, 1 to 8, 9 to 64 or 65 to 255
T1 to T3                    All zero (three draws in ten), else three values in order with each register left
                            at zero now and then, redrawn until the effective values keep T1 <= T2 <= T3 <= MAXVAL.
                            The model is given the same registers.
Memory                      Least latency 1 to 100 cycles, greatest from that to 250 cycles, AXI ready 10 to
                            100%, read data gaps 0 to 50%
Streams                     Transmit stalls 0 to 80%, receive gaps 0 to 80%
Line pace                   Every line at once, or one line every 20 to 600 cycles
Rate control                On in three draws in ten, with BUDGET from a sixteenth to half of SW x BITS, UPPER
                            up to twice SW x BITS, LOWER up to UPPER and any watermark, over one frame.
                            Off, one frame or two back to back.
==========================  ===================================================================================

With rate control off, the packets must equal the model's and the decoded frames its reconstruction. With rate
control on, the checks of ``near_change`` apply, except that NEAR need not move, since a drawn frame and budget
may never move it.

Checks
------

=====================================  ==================================================================
Check                                  Rule
=====================================  ==================================================================
Packets                                Every transmit beat equals the model's, bit for bit, with TLAST on
                                       the same beats, in the same order
Decoded frame                          Every destination pixel equals the model's reconstruction, or its
                                       decode of the faulty stream in a fault test. A stripe-line that the
                                       model never writes must have no byte written
Error bound                            Every decoded pixel is within the NEAR of its stripe-line, taken
                                       from the packet headers, and exact on locked stripes. Lines that the
                                       model conceals are held to the model's values alone
Destination bytes                      Every pixel was written by the block, except in an address window
                                       that answers writes with an error, no byte between a line's end
                                       and the stride was written, and the 16-bit container carries zeros
                                       above BITS
Counters and interrupt                 Error counters stay zero in clean runs. In fault tests DEC_LINES,
                                       CRC_ERRORS, CONCEALED_LINES and NEAR_MAX_SEEN are read as the
                                       monitor's status call reads them, and with LOST_LINES,
                                       HDR_ERRORS and DEC_FRAMES equal the model's counts (a frame ends
                                       when every lane has written its last line or moved on to a newer
                                       frame, or at the fourth decoder frame start after it), WR_ERRORS and RD_ERRORS equal
                                       the error bursts the memory model gave, and IRQ_STATUS holds
                                       exactly the bits that these counts set. ``irq_o`` follows them
Bus protocol                           The assertions of the bus models, plus the fixed AXI attributes,
                                       RREADY and BREADY high out of reset, TVALID held within a packet,
                                       idle ports in reset with WLAST, TLAST and PSLVERR low, and every
                                       control output known outside reset
Rate control                           The packet stream, every decision of the controller and its
                                       virtual buffer follow the rules, and the model recoding the frames
                                       with the NEAR of each header gives the same packets and decode (see
                                       `Rate control checks`_)
Context stores                         At every band end the encoder's and the decoder's store of each
                                       lane are equal, and equal to the model's dump (see below)
=====================================  ==================================================================

Context store check
-------------------

The bound checker ``fb_ctxstore_chk`` in ``dv/checkers`` compares the two context stores of every lane in
every test that runs the encoder into the decoder (the test kinds ``loopback`` and ``rate``). The testbench
binds it into ``fb_top``, and it follows the stores ``g_enc[i].u_enc_lane.u_ctx.u_ctxmem`` and
``g_dec[i].u_dec_lane.u_dlane.u_fwd.u_ctxmem`` through their ports and their valid bits. At every context
reset it takes the state that the reset discards: the valid bit of each of the 9 x 41 addresses with the value
last written to it, both run-interruption contexts with a flag that they were written since the last reset, and
RUNindex. A write in the reset cycle belongs to this state, since the store drops it as old contents. In every
cycle the checker also requires the store's valid bits, RUNindex and written interruption contexts to follow
the writes it has seen.

The packet headers on the transmit port tie each taken state to a band. The two ends reset at different points:
the encoder resets at the end of every raw line and again at every band start, and the decoder resets before
each line with CTXRST. A reset that finds no write since the last reset is therefore not recorded. A recorded
reset is expected before each line with CTXRST that follows a write, where the encoder writes on every line and
the decoder on the coded lines it decodes, and a count that differs fails the test. The state of a band is the
first recorded reset after its last line, or the store at the end of the test for the last band of a lane.

At the end of the test the states are compared by frame, stripe and last line of the band, in the terms of the
model's dump (`Context store dumps`_): equal valid bits, and equal fields where valid. The encoder's state is
compared with the decoder's, and each with the dump of ``fbref encode --ctxdump``, except that in a fault test
the decoder's state is compared with the dump of ``fbref decode --ctxdump`` on the faulty stream. Every
difference, a band that ends on one side only and an unreadable dump fail the test. The log line
``NOTE ... ctxstore:`` gives the number of band ends compared and of those not compared, which are:

* a band whose last line is raw. The encoder's store then holds the raw line's updates and the decoder's does
  not, and both are discarded by the reset that follows.
* in a fault test, a band that the model's decoder did not decode whole, taken from its lines file.

A test with no band end compared fails, unless every band of it ends on a raw line, which the log then says.
Such tests are ``checkerboard_raw``, ``loopback_noise_full_s64_b16``, ``loopback_m12_checker_s64_b12``,
``loopback_l1_runedge_s32_b8_l1``, ``loopback_l2_runedge_s32_b16_l2`` and the four loopback tests of the perf
group on noise and checkerboard frames. In
``near_change`` the model runs after the simulation, so only the encoder is compared with the decoder. The
values of the regular contexts are those seen on the store's write port, and the store's own read path is left
to its unit test and proof.

The deliberate test bug ``p1`` of ``dv/mutants/probes.tsv`` shows the check failing. In a copy of the RTL it
makes the decoder's stores alone mark the unused address (bank 0, row 0) valid on every write, which changes no
packet and no pixel. ``make mutants`` applies it with the mutants, and it counts as caught only when
``ctx_match_r4_near0`` fails with the checker's message on the encoder against the decoder.

Rate control checks
-------------------

The NEAR that rate control chooses depends on the timing of the memory and the stream, so no reference model
predicts it. It is checked at three levels.

The bound checker ``fb_rate_chk`` keeps a shadow of the controller written from the rules of *Frogbit-LS
interface specification*, section "Rate control and NEAR". For every lane it holds V and the current NEAR,
cleared when the encoder is enabled from idle. A finished line adds its reported length and subtracts the budget of its
frame's configuration copy, with a floor at zero, and the controller's own V must equal the shadow in every
cycle (above the range of the controller's register, it must only stay above every threshold). At the first
cycle of a NEAR request the checker applies the rule to the shadow's V and the beats waiting in that cycle:
one step up when V is above UPPER or the beats are above WATERMARK, else one step down when V is below LOWER
and the beats are below WATERMARK, then the limit of the ceiling. A locked stripe must be answered with 0 and,
with RATE.ENABLE clear, every other stripe with the ceiling. The answer must equal the shadow's. The checker
counts its decisions by reason and prints them at the end of the run. The testbench matches every length that a
lane reports against the LENGTH of that lane's packet on the transmit port, in order, so V is shown to grow by
the payload length and by SW x BITS for a raw line. A packet whose length never reached the controller fails the
test.

The testbench model ``fb_rate_monitor`` checks the packets on the transmit port in every top-level test. It takes
NEAR.CEILING, NEAR.LOCK, RATE.ENABLE and BUDGET as software last wrote them when it set CTRL.ENC_EN, so it assumes
that a test does not change them while the encoder runs. When CTRL.ENC_EN is set while a frame is still being
sent (its last packet in transmit order, from LINE and the HEIGHT of header beat 1, has not left), the frame
continues, so the monitor keeps that frame's settings and takes the new ones at the first packet of the next
frame. The ``reenable_config`` tests change them between frames under one enable, so they turn these rules off
and compare every packet with the model's coding of its frame instead. A locked stripe must be at NEAR 0, and
with RATE.ENABLE clear every other stripe at the ceiling. With RATE.ENABLE set, NEAR never exceeds the ceiling
and moves by at most one step from one packet of a stripe to the next, within and across bands and frames and
across an enable that continues a frame, until the encoder is enabled from idle. A test with rate control
enabled that sees no packet fails. The monitor prints the mean payload a stripe-line of every frame against the budget as
a ``MEASURE`` line.

After a rate test, ``run_tests.py`` checks the same rules on the captured packets, fails a run in which NEAR
never moved, and has the model code the frames with the NEAR of each header, which must give the captured
packets bit for bit and the decoded frame. Where the watermark is above the 126 beats that a lane's packet store
can hold, the beats waiting never decide, and the script also replays the rule on the packet stream alone. It
works out V of every stripe from the LENGTH fields, from zero at the enable and across frames, and accepts each
line's NEAR if the rule gives it from the NEAR of the line before and from V either with or without the length
of that line, since the specification lets a lane start a line before that length has been added. In
``near_change``, ``processor_end`` and ``processor_end_step`` every NEAR follows from V without that length.

In a color rate test the replay follows the component-lines of each stripe in coding order. V grows by the
LENGTH of every component-line and shrinks by one budget, with the floor at zero after each, and the NEAR of
component 0 must follow from V with or without the length of component 2 of the line before. Components 1 and 2
must carry the NEAR of component 0.

NEAR bounds of the step test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``processor_end_step`` enables the encoder, sends a 12-bit full-range noise frame and then a flat frame, with
BUDGET.BITS B = 3,600, RATE_THRESH.UPPER U = 7,200, RATE_THRESH.LOWER L = 3,600, RATE.WATERMARK 255 and
NEAR.CEILING C = 3. A stripe is SW = 480 pixels wide, so a raw line carries R = 5,760 bits, and a frame has
H = 64 lines. The bounds below follow from the specified rule and these values.

* A lane's packet store holds two packets of at most 63 beats, so the beats waiting never exceed 126. With a
  watermark of 255 they never force a step up and never hold back a step down, and V alone decides.
* At the decision for line n, V holds the lengths of all earlier lines of the stripe except, possibly, that of
  line n - 1, since a lane may start a line before the previous line's length has been added.
* Noise frame. At NEAR 3 or less the quantized error of uniform noise takes about 586 equally likely values,
  whose entropy is 9.2 bits, so every line of an unlocked stripe carries at least 9 x SW = 4,320 bits and adds
  at least G = 4,320 - B = 720 to V. V therefore never falls, and at the decision for line n it is at least
  (n - 1) x G, whatever it was at the frame start. It is above U from line n0 = floor(U / G) + 2 = 12 on, every
  decision from there steps up, and NEAR is at the ceiling from line n0 + C - 1 = 14 to the end of the frame.
* Flat frame. Every line is one run to its end and carries no payload, so it takes B from V. V starts at 0
  when the encoder is enabled and a noise line adds at most R - B, so V is at most H x (R - B) = 138,240 when
  the flat frame begins, and at most 138,240 - (m - 1) x B at the decision for its line m. It is below L from
  line m0 = floor((138,240 - L) / B) + 2 = 39 on, every decision from there steps down, and NEAR is 0 from line
  m0 + C - 1 = 41 to the end of the frame.

The test fails when an unlocked stripe is off the ceiling on a noise line from 14 on, or above 0 on a flat line
from 41 on. It also fails when the premises do not hold in the headers: a noise line under 4,320 bits or a flat
line with a payload. ``run_tests.py`` computes the bounds from the register values with the same formulas.
In the run of the quick group (``make test-top``, part of ``make test``) that gave the figures below, every
unlocked stripe was at the ceiling from line 7 of the noise frame and at 0 from line 26 of the flat frame.

Payload against the budget
~~~~~~~~~~~~~~~~~~~~~~~~~~

The mean payload a stripe-line that ``processor_end`` and ``processor_end_step`` report, from the same run of
``make test-top``, with a budget of 3,600 bits. The budget is what rate control aims at, not a target of the
requirements, so a frame above it does not fail.

=====================================  ==================  ==================
Frame, in the order sent               Unlocked stripes    All stripes
=====================================  ==================  ==================
Phantom                                3,456.5             3,457.3
Overlay on a ramp                      836.1               827.0
Low-amplitude noise                    3,693.0             3,794.6
Full-range noise (step test)           4,904.5             5,118.4
Flat (step test)                       0.0                 0.0
=====================================  ==================  ==================

Measurements
------------

The measurements are printed as ``MEASURE`` lines with the make target that ran them, and collected into
``measurements.txt`` in the test build folder. A measurement that cannot be made fails its test, and with
``+check_targets=1`` a missed target fails it too.

.. list-table::
   :header-rows: 1
   :widths: 22 64 14

   * - Quantity
     - How it is taken at the ports
     - Target
   * - Encoder cycles a pixel, a lane
     - From the first ``lines_ready`` pulse to the last beat of the lane's last packet, over SW x H pixels, every
       line ready at once. This bounds the lane's own rate from above.
     - 1.2
   * - Decoder cycles a pixel, a lane
     - From the last beat of the first packet to the last write response of the lane's last line, over SW x H
       pixels, every packet queued at once. Also an upper bound.
     - 1.2
   * - Encoder latency
     - ``lines_ready`` of line n to the last transmit beat of line n, worst line, with lines paced at 617 cycles
     - 1,234
   * - Decoder latency
     - Last receive beat of line n to its last write response, worst line
     - 1,234

Every measurement runs at three simulator seeds, which draw different memory latencies and ready patterns, and
each of them must meet the target. Memory latency is drawn from 20 to 100 cycles, or fixed at 100 in
``latency_noise16`` and
``latency_checker12``, and the stream ports run without backpressure in these tests.

Receive waits
~~~~~~~~~~~~~

Every test that sends packets to the receive port prints the longest wait of the port (TVALID high and TREADY
low, in cycles) as a ``MEASURE rx_wait`` line, and the cycles of the longest wait that the memory did not hold
back, with the write bursts issued meanwhile, as ``MEASURE rx_wait_own``. The bound checker
``fb_rx_wait_chk``, bound into ``fb_top`` in every top-level test, asserts the bound of *Frogbit-LS interface
specification*, section "Receive checks", on every wait: at most 2,048 cycles plus 48 a write burst, counting
only the cycles in which the memory does not hold the write port back. The figures below are from the run of
the quick group (``make test-top``).

=====================  ==============  ================  ============  ==========
Test                   Longest wait    Not held back     Bursts        Bound
=====================  ==============  ================  ============  ==========
``loss_three_runs``    555             23                42            4,064
``rx_wait_third_run``  50,894          7,074             698           35,552
=====================  ==============  ================  ============  ==========

In ``rx_wait_third_run`` the wait is the third run of owed lines: with the same stream but without the two later
losses of lane 2 (a probe run once, not in the test list), the longest wait was 228 cycles. Of the waits in which
a lane only decodes, the longest in the quick group was that of ``random_3``, 618 cycles, 578 of them not held
back, with one write burst. Almost all of the
long wait is the memory at a ready rate of 15%, and the rest is the write master writing the owed lines of
every lane, 10 cycles a burst against the 48 allowed.

Tests
-----

=================================  ========================================================================
Test or group                      Purpose
=================================  ========================================================================
``reg_reset``                      Reset value, access type and writable bits of every register, RO and
                                   CNT registers under writes, PSLVERR and zero read data on unmapped
                                   offsets, zero wait states, BUILD for the configuration
``reg_after_reset``                An access in the first cycle after reset, a second reset clears a
                                   written register
``encode_*``, ``decode_*``         Each side alone on small frames of every class, against the model
``overlay_near0``, ``_near3``      White text on black through the loopback, stripes 3 and 4 locked
``checkerboard_raw``               Every line raw, bands of 4 lines
``raw_then_coded``                 Coded lines that reuse contexts after raw lines, at NEAR 2
``run_to_edge``                    Rows over noise whose runs end at the stripe edge or one pixel before
                                   it. At NEAR 0 most of its lines are sent raw, so the coded runs to
                                   the edge are reached by the next two tests
``run_to_edge_smooth``, ``_b16``   Rows of a ramp ending in a run of one value a stripe, at the stripe
                                   edge, one pixel before it or over the whole line, at 8 bits and NEAR
                                   0, and at 16 bits, NEAR 2 and bands of 4 lines
``escape_16bit``                   Length-limited escapes at 16 bits
``loop_b16_near*``, ``_m8_near*``  The decoder's loop at MAX_BITS 16 with 16-bit frames and at MAX_BITS
                                   8 with 8-bit frames, one test for each ceiling from 0 to 15, half of
                                   the stripes locked at NEAR 0 and bands of 4 lines, on lines of
                                   texture, values near 0 and near MAXVAL with spikes to half scale and
                                   to the other end, a sawtooth and alternating ends. Each test fails
                                   before the simulation unless the model's coding, in its coded lines
                                   at each of the two NEAR values, has a regular escape where the code
                                   can reach one (every NEAR at 16 bits, NEAR 0 to 4 at 8 bits), the
                                   modulo wrap at both ends, the clamp to 0 and to MAXVAL above NEAR 0
                                   and the three cases of the median with both context signs.
                                   Backpressure on every port at odd ceilings
``loop_b16_k``, ``loop_m8_k``      One band a frame at NEAR 0, with noise of a different amplitude on
                                   each stripe. The model's coded lines must use every k from 0 to B - 1,
                                   the largest that an error reduced modulo RANGE allows
``loop_*_near_map``                The model's packets of the same kind of frame, 48 lines high, into
                                   the receive port with NEAR 0 to 15 in turn, changing every 4 lines
                                   inside bands of 16 lines, with receive gaps. The same events must
                                   occur at every NEAR from 0 to 15
``loop_m16_b8_*``                  8-bit frames on the 16-bit build at ceilings 2 and 13, with the
                                   checks of ``loop_b16_near*``
``near_change``                    Rate control moves NEAR inside a band, checked against the model
``rate_watermark``                 Rate control with a low watermark and transmit backpressure, so the
                                   beats waiting step NEAR up or hold back a step down
``processor_end``                  The processor end of the requirements: 3840 x 64 at 12 bits, 16-bit
                                   containers at a stride of 7680 bytes, ceiling 3, lock 0x18, budget
                                   3600, RESTART_LINES 16 and rate control on, over a phantom, an
                                   overlay on a ramp and low-amplitude noise sent one after the other.
                                   The mean payload a stripe-line of each frame is reported
``processor_end_step``             The same settings over full-range noise and then a flat frame, NEAR
                                   within the bounds of `Rate control checks`_
``monitor_end``                    The monitor end: the model's packets of the phantom at NEAR 0 to 3
                                   into the receive port, destination base 0x4000_0000 and stride 7680,
                                   DEC_LINES, CRC_ERRORS, CONCEALED_LINES and NEAR_MAX_SEEN against the
                                   model's decode
``monitor_end_faults``             The same with one packet dropped and one corrupted
``loopback_*``                     Loopback with backpressure on every port, two frames back to back,
                                   one band a frame, NEAR up to 15 with locked stripes
``ctx_match_*``                    Loopback of small frames with raw lines and runs to the stripe edge
                                   at RESTART_LINES 1, 4, 16 and 0 and NEAR 0 to 7, for the context store
                                   check
``loopback_drop``, ``_flip``       A lost packet, a corrupted packet, both, decode and counters against
                                   the model's decode of the same stream
``loss_at_band_end``               A packet lost on the last line of a band, decoding resumes at the
                                   band start that reveals the loss
``outage_all_lanes``               Eight lines lost on every lane
``loss_one_line_all_lanes``        One line lost on every lane at once
``loss_last_line_rl0``             The last line of a frame lost at RESTART_LINES 0 on two lanes: the
                                   line is never written, counts as lost only, the next frame is whole
``loss_write_backpressure``        Losses on four lanes with AWREADY and WREADY at 15% and write
                                   responses after 40 to 160 cycles
``loss_write_errors``              The same losses with SLVERR on two destination lines, which hold
                                   concealed and decoded lines
``flip_each_beat``                 One bit inverted in header beat 0, header beat 1, the payload and
                                   the trailer of four packets: CRC errors
``flip_header_checks``             Bits inverted in SYNC, LENGTH and the LANES field: header errors,
                                   one of them also with a bad CRC
``packet_cut_short``               TLAST on header beat 0, on header beat 1 and on the first payload
                                   beat
``packet_overrun``                 Packets that run one and three beats past the end that LENGTH
                                   implies, the extra beats copies of the trailer
``malformed_payload``              Two payloads cut to one and two beats, with LENGTH and the CRC made
                                   to match, so that they pass the receive checks but cannot be
                                   decoded: each line is lost and concealed, and the lane waits for
                                   the next band start
``geometry_change``                Frame 5 at 10 bits up to line 7, then the same FRAME at 12 bits from
                                   line 8: the lanes start a new frame, whose lines 0 to 7 are lost and
                                   concealed as zeros, and the old frame's lines 8 to 15 stay unwritten.
                                   One destination is checked, as the new frame leaves it
``geometry_width``,                Frame 5 (64 x 16, 10 bits) up to line 7, then the same FRAME from
``geometry_height``,               line 8 at WIDTH 128, at HEIGHT 24 or at BITS 12, each frame with a
``geometry_bits_frames``           destination of its own that is programmed before the new frame's
                                   first packet (a ``decode_frames`` test). The old frame is checked
                                   before and after the new frame, the new one in its own geometry, and
                                   LOST_LINES (the old frame's 8 lines a lane and the new frame's lines 0
                                   to 7), CONCEALED_LINES, DEC_LINES and DEC_FRAMES before and after it
``geometry_width_shared``,         The same new-frame rule at WIDTH 64 to 128 and 128 to 64 and HEIGHT
``_width_narrower_shared``,        16 to 24 and 16 to 12, the new frame written over the old frame's
``geometry_height_shared``,        destination with settings that hold both. The old frame is checked
``_height_shorter_shared``         before the new one arrives, the new one at the end
``owed_at_new_frame``              Lines 4 to 11 of a frame lost on every lane, then a new frame at once
                                   through a slow memory. Every owed line is written whole or not at
                                   all, in line order, and the lines left unwritten are taken off the
                                   model's CONCEALED_LINES and DEC_LINES. The test fails when no owed
                                   line is left at the new frame
``dst_same_frame_twice_l8``,       Two frames of FRAME 4 (128 x 8, 8 bits) back to back, as from a
``_l1``                            restarted encoder, the second one's DST_BASE written once the first
                                   has a line in memory, write addresses taken in bursts (AWREADY high
                                   1 to 3 cycles, low 10 to 40). A ``frame_destinations`` test: every
                                   byte that reaches memory is checked against the frame whose
                                   destination holds it, each frame against the model in its own
                                   destination, and the counters against the model's decode. The test
                                   fails when the first frame was wholly in memory before the second
                                   started, since the case was then not reached
``color_dst_same_frame_twice_l8``  The same two frames in MODE 2, each with three destination planes of
                                   its own, programmed once the first frame has a line in memory (a
                                   ``color_destinations`` test). Every byte is checked against the plane
                                   whose destination holds it, and the test fails as not reached when the
                                   first frame was wholly in memory before the second started
``dst_lane_two_frames_behind``     Frames 10 to 14 at one band a frame, each with its own destination.
                                   Lane 7 loses line 2 of frame 10 and drops the rest while it waits
                                   for a band start, loses frame 11, and the link pauses 1,500 to 4,000
                                   cycles before its first packet of frame 12, with slow write
                                   addresses. Lane 7's owed lines of frame 10 are written at frame 10's
                                   destination, whole, or not at all, and must still be owed when frame
                                   12 starts
``dst_reuse_wait_decoding``        Frames 30 to 34 at 3840 x 8, each with its own destination. Lanes 0
                                   to 6 receive frame 30, then lane 7 its eight lines of it, then lanes
                                   0 to 6 line 0 of frames 31 to 33 and all lanes frame 34, whose first
                                   packet ends frame 30 and takes its destination copy. The memory
                                   takes every write at once. The receive port must hold the last beat
                                   of frame 34's first packet, and every line of frame 30 must be at
                                   its own destination. The test fails as not reached unless a line of
                                   frame 30 is first written more than 64 cycles after that beat is
                                   offered
``dst_reuse_drop_owed``            The same frames at one band a frame through a slow memory (AWREADY
                                   high 1 cycle, low 30 to 60), lane 7 losing line 1 of frame 30 and
                                   receiving nothing more. Of lane 7's owed lines not begun when frame
                                   34 ends frame 30, at most one (taken by the write master) may be
                                   written, and the rest count in LOST_LINES only. The test fails as
                                   not reached unless two owed lines are left at that frame start
``dst_reuse_idle_lane``            The same frames, lane 7 receiving lines 0 to 3 of frame 30 and then
                                   nothing until lines 4 to 7 of frame 30 after frame 34. DEC_LINES,
                                   LOST_LINES, CONCEALED_LINES and DEC_FRAMES are read with the writes
                                   settled before frame 34 and before lane 7's next packet, which
                                   starts a new frame at a destination of its own: lines 0 to 3
                                   concealed as zeros, lines 4 to 7 decoded from the band start
``dec_frames_even_numbers``        Frames 0, 2, ..., 78 at 3840 x 64, every lane receiving only line 0
                                   of each, back to back, write responses 200 cycles after the last
                                   beat. DEC_FRAMES against the frames that every lane has left in the
                                   model's decode
``dec_frames_even_numbers_l1``     The same frames at LANES 1 and 480 x 64
``color_dec_frames_even_numbers``  The same frames in MODE 2 at 3840 x 64
``late_write_responses_l1``        Frame 20 at 32 x 8 (LANES 1, 8 bits, RESTART_LINES 7) brings only
                                   line 7, frames 21 to 28 only line 3 each and frame 29 every line,
                                   each frame with its own destination. The memory takes every write at
                                   once and holds every write response until the link is idle before
                                   frame 29, so frame 20's last line and seven owed lines wait for their
                                   responses while frame 28 takes frame 20's destination copy. Once the
                                   responses have returned, DEC_FRAMES must give the model's count
                                   (frames 20 to 27, frame 28 not ended) and DEC_FRAME must not have
                                   been set again. The script checks the model's counts against a count
                                   by the rules of "Interrupt". The test fails as not reached unless
                                   eight bursts, frame 20's last line among them, wait at the release
``late_write_responses_l8``        The same at 64 x 8 and LANES 8, lane 7 alone receiving line 7 of
                                   frame 20. After the release lanes 0 to 6 receive line 7 of frame 28,
                                   and DEC_FRAMES and DEC_FRAME are read again with the writes settled.
                                   Frame 28 has not ended, since lane 7 has neither written its last
                                   line of it nor left it
``color_late_write_responses_l1``  The same as ``late_write_responses_l1`` in MODE 2, with write
                                   addresses taken one every 200 to 300 cycles, so that the three
                                   decoded component-lines of line 7 are among the eight bursts held
``lost_lines_cut_short_l8``,       Six frames of WIDTH 8 x LANES and HEIGHT 4,095 with consecutive
``_l1``                            numbers, every lane receiving only line 0 of each, back to back.
                                   LOST_LINES against the model, whose count the script also checks
                                   against a count by the rules of "Frames and lines"
``color_lost_lines_cut_short_l8``  The same six frames in MODE 2 at LANES 8, so each new frame cuts the
                                   one before short by 12,282 component-lines a lane. LOST_LINES against
                                   the model and against a count by the rules of "Decoder order, loss and
                                   concealment"
``color_lost_lines_late_band_l8``  A MODE 1 frame 0 cut after line 0, then frame 1 from the band start at
                                   line 4,092: one packet shows each lane 24,558 lost component-lines,
                                   12,276 of them concealed as zeros. LOST_LINES, CONCEALED_LINES and
                                   DEC_LINES against the model, LOST_LINES also by the same rules
``frame_number_repeat``            Frame 7 cut in mid-frame, reception resumes at a lower line of frame
                                   263 (the same low 8 bits of the 16-bit FRAME), on four lanes at a band
                                   start. Those four finish the frame, the others are cut again, then
                                   all resume at a lower line of a frame with the same 16-bit number.
                                   Each lower line starts a new frame and the old tails stay unwritten.
                                   A line of packets every 300 cycles leaves time to write owed lines
``stop_quiet_link``                DEC_EN cleared 50 cycles after the link went quiet in mid-frame, the
                                   lanes at two different lines and one of them waiting for a band
                                   start after a loss: the rest of every lane's frame is
                                   concealed, DEC_BUSY falls only with no write outstanding, then
                                   packets for the disabled decoder change nothing
``stop_and_restart``               The decoder stopped in mid-frame with a lane still owing lines, then
                                   enabled again for a whole frame, which every lane takes as new
``stop_and_resume``                Every lane acts on a stop in mid-frame, and the link then goes on with
                                   the same frame, whose next packet is a decoder frame start
``dec_en_toggle_keeps_frame_t1``   DEC_EN cleared and set again while the lanes hold their frame, once
                                   in a run of two frames (``_t4`` four times), and four times within
                                   one frame (``dec_en_toggle_keeps_frame_in_frame``). Every lane keeps
                                   its frame, the pixels equal the model's, and DEC_FRAMES counts the
                                   frames sent
``loss_three_runs``                Three separate losses on one lane with everything queued at once and
                                   write backpressure, so that three runs of owed lines meet
``rx_wait_third_run``              The longest receive wait: every lane owes lines 1 to 39 of a 3840 x 64
                                   frame, and lane 2 then loses lines 41 and 45, so the packet of line 46
                                   would start its third run while both its receive buffers are full,
                                   with AWREADY and WREADY at 15% (see `Receive waits`_)
``conceal_meets_decode``           Losses on six lanes followed at once by raw lines queued back to
                                   back, under write backpressure, so that concealment writes and
                                   decoded lines meet on the decoder line buffer's read port
``outage_half_frame``              Lines 8 to 39 of a 3840 x 64 frame lost on every lane, then a clean
                                   frame, packets paced at one line every 617 cycles and a memory that
                                   takes every beat (see below)
``outage_lines_4_to_23``           Lines 4 to 23 lost in the same way, through the memory model's
                                   default ready rate and latency (see below)
``outage_half_frame_c16``          The case of ``outage_half_frame`` in the 16-bit destination
                                   container (see below)
``loss_l2``                        Losses, a corrupted packet and a packet cut short at LANES 2
``stop_quiet_link_l2``             The decoder's stop with the link quiet at LANES 2
``axi_errors``                     SLVERR on source reads and DECERR on destination writes, RD_ERRORS,
                                   WR_ERRORS, AXI_ERR and its clearing by a write of one
``config_error``                   An invalid width stops the encoder before any read
``pulse_lost_in_reset``            A pulse while in reset is lost, the next frame is coded
``missing_pulse``                  A line pulse missing, the next frame start is a sync error
``early_frame_start``              A frame start in mid-frame, the old frame finishes, the next is skipped
``stop_quiet_source``              ENC_EN cleared in mid-frame with no further pulses, the frame completes
``encoder_restart``                The encoder restarts at frame 0 with new settings, the decoder follows
``encoder_reenable``               ENC_EN cleared and set again in mid-frame: the frame goes on, and the
                                   next one is sent with the next frame number
``encoder_reenable_fast``          The same at a 20-cycle line pace, so that the next frame's pulses come
                                   before the continuing frame has been fetched
``encoder_reenable_config_even``   ENC_EN cleared and set again after line 0 of frame 0 has been sent,
                                   and the registers of the next frame (BITS 10 to 12, NEAR 0 to 3, a
                                   lock mask, another band length, source and destination) written
                                   after the re-enable. The next frame is number 1 and takes the
                                   other copy. Every packet is compared with the model's coding of
                                   each frame in its own settings, and each frame with the model's
                                   reconstruction in its own destination. The test requires the next
                                   frame's first read before the continuing frame's last packet
``encoder_reenable_config_odd``    The same with the re-enable in frame 1 and the registers written
                                   before it
``encoder_reenable_reads_done_*``  Frame 0 (HEIGHT 10, BITS 13, NEAR 0, default thresholds) sent but for
                                   its last 1 to 4 lines when the transmit port stalls, ENC_EN cleared,
                                   and once every read of the frame has completed and with ENC_BUSY
                                   still set, thresholds 1, 2 and 3, HEIGHT 9, BITS 10 and a ceiling of 3
                                   written and ENC_EN set again before the next frame's pulses. Frame 0
                                   must equal the model's coding in its own settings and the next frame
                                   its coding as frame 1 in the new ones. ``_s128`` and ``_s960`` differ
                                   in width, ``_lock`` changes only NEAR.LOCK, so the last lines of
                                   frame 0's locked stripes must stay at NEAR 0
``source_ahead_three_frames``      Three frames of 8 lines with all 24 pulses in consecutive cycles,
                                   each frame start after the 8 pulses of the frame before: three frames
                                   numbered 0 to 2, no sync error and SYNC_ERR clear
``source_ahead_early_k*``          Every pulse of frame 0 at once, then, once its first read has been
                                   issued, the first k pulses of frame 1 and a frame start: one sync
                                   error, frame 1 sent whole, and a frame start issued 50 cycles after
                                   the last read of frame 1 has returned starts frame 2
``source_ahead_three_frames_l1``   The three frames of ``source_ahead_three_frames`` at LANES 1
``color_source_ahead_m2``          The same three frames in MODE 2
``source_ahead_height_up``,        Frame 0 (3840 wide, 12-bit noise) held behind a stalled transmit port
``_down``                          with frame 1's pulses credited behind it, then FRAME_SIZE.HEIGHT
                                   written from 16 to 24 lines, or from 24 to 16, before frame 2's frame
                                   start. Frame 1 has not begun, so that frame start judges it by the new
                                   HEIGHT. Up, it is a sync error, frame 1 is finished with its last 8
                                   lines taken as ready, frame 2's pulses are discarded and its frame
                                   start is sent again once frame 1 has been fetched. Down, there is no
                                   sync error. Frames 1 and 2 must equal the model's coding at the new
                                   HEIGHT, and the test fails as not reached when frame 0's last line was
                                   requested before frame 2's frame start
``rate_reenable_*``                Rate control on noise with BUDGET 0 and both thresholds 0, so NEAR
                                   climbs one step a line to a ceiling of 4 to 8. ENC_EN is cleared and
                                   set again 1 to 10 cycles apart once every stripe has sent line 7, and
                                   NEAR must go on moving by at most one step. At LANES 8 and LANES 1
``reset_mid_encode``, ``_decode``  Reset in mid-traffic on each side and on both, an access in the first
                                   cycle after it, then a clean frame
``*_l1``, ``*_l2``, ``*_l4``       Builds with 1, 2 and 4 lanes
``*_m8`` to ``*_m15``              Builds with MAX_BITS 8, 10 and 12 at LANES 8, and 9, 11, 13, 14 and 15
                                   at LANES 2 with BITS at MAX_BITS and the source container packed
                                   where BITS allows. With ``reg_reset_l1_m8``, ``_l1_m12``,
                                   ``_l2_m8`` and ``_l4_m12``, every build that ``make lint`` checks
                                   is also simulated.
``random_*``                       Random settings on fixed seeds, see `Random tests`_
``latency_*``, ``perf_*``          Full-width frames of every class, the targets above, each at three memory
                                   seeds (the names without a suffix and with ``_s2`` and ``_s3``)
=================================  ========================================================================

Cover points
------------

=================================================  ===================================================
Cover point                                        Where it is reached
=================================================  ===================================================
Raw line, raw line followed by a coded line         ``checkerboard_raw``, ``raw_then_coded``
End-of-line run, payload of zero bits               ``run_to_edge_smooth``, flat fills (covergroup bins
                                                    ``run_to_edge`` and ``whole_line_run``)
Run interrupted on a stripe's last pixel            ``run_to_edge_smooth`` (bin
                                                    ``run_interrupted_at_last``)
Escape code at 16 bits                              ``escape_16bit`` (bin ``escape_16_bits``)
Escape, wrap, clamp and median case at each NEAR    ``loop_b16_near*``, ``loop_m8_near*`` (fail when the
                                                    model's trace of the test's coding lacks one)
Every k from 0 to B - 1 at 8 and 16 bits            ``loop_b16_k``, ``loop_m8_k`` (the same)
The same at every NEAR, changing inside a band      ``loop_b16_near_map``, ``loop_m8_near_map`` (the same)
NEAR change inside a band                           ``near_change`` (fails when NEAR never moves)
NEAR up on the beats waiting alone, NEAR down       ``rate_watermark`` (fails when either is missing,
                                                    from the counts of ``fb_rate_chk``)
NEAR to the ceiling and back to 0                   ``processor_end_step`` (fails past the bounds of
                                                    `Rate control checks`_)
Transmit stall, receive gap                         cover property in the sink, every ``STALLS`` test
Write data ahead of its address                     counted by the memory model
Read and write error responses                      ``axi_errors``
Reset with transfers outstanding                    ``reset_mid_*``
Color packets of MODE 1 and 2, of each component,   ``color_loopback_*`` (covergroup ``cg_color``, on
coded and raw, with and without BAND                either port)
Color packet, color round of the mux, RUNindex      ``color_loopback_*`` (cover properties of
of another component swapped in                     ``fb_pack_chk``, ``fb_txmux_fv_chk`` and
                                                    ``fb_ctx_chk``)
Transform's prediction clamped to 0 and to MAXVAL   ``color_clamp_b8``, ``_b16`` (bins
                                                    ``clamp_to_zero`` and ``clamp_to_maxval``)
Transform run of component 1 and of component 2     ``color_clamp_b8``, ``color_run_edge_c2`` (bins
to the stripe edge                                  ``run_to_edge_c1`` and ``run_to_edge_c2``)
Color component-line lost, of each component        ``color_loss_c0_band_end``, ``color_loss_c1``,
                                                    ``color_loss_c2_band_end`` (bins of
                                                    ``cg_color_losses``)
=================================================  ===================================================

The model's self-tests show which coding corners its round trips reach. Line and branch coverage of the RTL
is taken from the Verilator runs.

Covergroups
~~~~~~~~~~~

The testbench model ``fb_stream_coverage`` holds covergroups for the corner cases of the requirements, the
error classes of the receive path and the color cases of the test plan. They are sampled from what the testbench sees: the packet headers on
both stream ports, the packets taken at the receive port while software has the decoder enabled, and the
reference model's coding of every packet. ``make coverage`` counts every bin and fails, naming the bin, when
no run reached it.

The coding corners come from ``dv/tests/coding_events.c``, which links the model's library, codes the test's
frames as ``fbref encode`` does and reads the model's trace of every coding step. For each packet it writes the
runs that end at the stripe edge, the runs interrupted on the last pixel, whether the line is one run, and the
length-limited escapes, all zero for a raw line. ``run_tests.py`` passes the file to the simulation, leaving out
the packets that a ``decode_loss`` test drops or cuts short, and the testbench samples it at the end of the
test. Since every packet of a passing test equals the model's, or was decoded to the model's pixels, the device
coded or decoded each event. Rate tests and tests whose stream is built from pieces are not sampled, because
the model codes them with other NEAR values or frame numbers.

The coding events of the transform come from the reference model's trace of every MODE 2 test that codes or
decodes its packets whole (``loopback``, ``encode`` and fault-free ``decode`` tests). ``run_tests.py`` reads
each coded packet of components 1 and 2, forms the transform's prediction P'c + g(x) of every regular sample
with g(x) from the model's reconstruction of component 0, and counts the predictions below 0 and above MAXVAL,
which the clamp brings to 0 and to MAXVAL, and the runs that start after the first sample and reach the stripe
edge. It writes one line a packet (``color_events.txt``), and the testbench samples the file at the end of the
test, as it does the grayscale corners. The same counts decide the premises of ``color_clamp_b8``, ``_b16``
and ``color_run_edge_c2``. A color loss is taken from the receive port: an intact color packet whose position
in its lane's coding order (three a line, component 0 to 2) lies past the expected one inside the same frame
and MODE counts every skipped component-line by its component, whether its packet was dropped or failed the
receive checks.

The receive classes follow the receive checks of *Frogbit-LS interface specification*. The testbench takes
each packet whole, checks the header fields, LENGTH, the beat that carries TLAST and the CRC in that order, and
for an intact packet follows the frame and next line of its lane. In every test with link faults, the count of
CRC failures must equal the model's CRC_ERRORS and the sum of the other classes its HDR_ERRORS.

=====================================  ===================================================  ========================
Bin                                    Sampled when                                         Reached in
=====================================  ===================================================  ========================
``cg_corner_cases.run_to_edge``        A coded line has a run that starts after its first   ``run_to_edge_smooth``,
                                       pixel and ends on its last                           ``overlay_near0``
``run_interrupted_at_last``            A run is interrupted on the stripe's last pixel      ``run_to_edge_smooth``
``whole_line_run``                     A coded line is one run to its end (LENGTH 0)        ``encode_flat_zero_*``
``escape_16_bits``                     A coded line at BITS 16 holds a length-limited       ``escape_16bit``
                                       escape
``near_change_above``                  A packet without BAND has another NEAR than the      ``near_change``,
                                       packet of the line above it in the same frame        ``monitor_end``
``all_raw_frame``                      Every packet of a frame on the transmit port is RAW  ``checkerboard_raw``
``cg_receive_errors.crc``              Only the CRC fails                                   ``flip_each_beat``
``header``                             SYNC, VERSION, STRIPE, LANES, BITS, WIDTH or LINE    ``flip_header_checks``
                                       fails
``length``                             LENGTH is above SW x BITS, or not SW x BITS with     ``flip_header_checks``
                                       RAW set
``early_tlast``                        TLAST comes before the beat that LENGTH implies      ``packet_cut_short``
``late_tlast``                         TLAST is missing on that beat                        ``packet_overrun``
``frame_order``                        An intact packet has another FRAME than its lane     ``frame_number_repeat``
                                       inside a frame, or starts a frame above line 0
``line_order``                         An intact packet of the lane's frame has another     ``loopback_drop``,
                                       LINE than the one expected                           ``loss_three_runs``
``cg_color.cp_color_comp``,            A packet of VERSION 2 passes either port, by         ``color_loopback_*``
``cp_color_mode``, ``cp_color_raw``,   component, MODE, RAW and BAND, with the crosses of
``cp_color_band``                      component, MODE and RAW and of component and BAND
``cg_color_coding.clamp_to_zero``      A coded packet of component 1 or 2 in MODE 2 has a   ``color_clamp_b8``,
                                       regular sample whose prediction is clamped to 0      ``_b16``
``clamp_to_maxval``                    The same, clamped to MAXVAL                          ``color_clamp_b8``,
                                                                                            ``_b16``
``run_to_edge_c1``, ``_c2``            A coded packet of component 1 (2) in MODE 2 has a    ``color_clamp_b8``,
                                       run that starts after its first sample and reaches   ``color_run_edge_c2``
                                       the stripe edge
``cg_color_losses.comp[0]`` to         A component-line of component 0 (1, 2) is skipped    The three
``comp[2]``                            on the receive port inside its lane's color frame    ``color_loss_*`` tests
=====================================  ===================================================  ========================

A context halving in the cycle that the context is forwarded is reached inside the loop, where no port shows
it. It is a cover property of the encoder loop's bound checker ``fb_ctx_chk`` (a forwarded hit from the update
stage whose count has reached the halving value), and ``make coverage`` counts it with the other cover points.

The one waived cover point, read data stalled by the block (``rvalid_o && !rready_i`` in ``fb_axi_mem``), stays
waived. The interface specification keeps ``axi_rready_o`` high whenever the block is out of reset, the
testbench asserts that in every test, and a read master that stalls read data would break that rule, so no
test can reach the point without showing a fault.

*Frogbit-LS interface specification*, section "Write-back order", has the lines owed after an outage of half a
frame on every lane written within a third of a frame after the loss is found, while decoding goes on at full
rate, with a memory that takes a beat every cycle. Because a lane writes nothing more for a frame once its next
frame has started, the owed lines must also be written before the first packet of the next frame.
``outage_half_frame`` runs this outage scaled by the frame height, 64 lines for 2,160, with the full width of
3840 pixels and the 4K60 pace of one line of 8 packets every 617 cycles kept, and with a memory that takes every
beat. Lines 8 to 39 are lost on every lane and found at the band start of line 40 (RESTART_LINES 8), which
leaves 24 line periods for 32 owed lines a lane while lines 40 to 63 are decoded. A clean frame follows. The
loss is taken as found for each lane at the last receive beat of its packet of line 40. The test fails when the
last write response of a lane's owed lines comes later than a third of the frame after that lane found the loss,
where the frame is the test's height times its line period (64 x 617 / 3 = 13,162.7 cycles, 21.3 line periods). It also fails
when an owed line has no write response before every packet of the next frame's line 0 has arrived, when a
decoded line of either frame takes longer than the decoder latency target from its last receive beat to its last
write response, or when the receive port holds back any beat. CONCEALED_LINES and DEC_LINES equal to the model's
counts show that no owed line was dropped. ``outage_half_frame`` writes the 12-bit container, and
``outage_half_frame_c16`` runs the same case in the 16-bit container, for which the specification gives its
arithmetic. Both print the figures below as ``MEASURE outage_third`` and ``MEASURE outage_decoder_latency``.

=========================  =========  =============================  ========================================
Test                       Container  Last owed write response       Worst decoded line, last receive beat to
                                      after the loss is found        last write response
=========================  =========  =============================  ========================================
``outage_half_frame``      12-bit     12,579 cycles (20.4 line       744 cycles
                                      periods, 31.9% of a frame)
``outage_half_frame_c16``  16-bit     13,111 cycles (21.2 line       771 cycles
                                      periods, 33.2% of a frame)
=========================  =========  =============================  ========================================

In both tests the figure is that of lane 7, and the last packet of the next frame's line 0 arrives 14,714 cycles after the loss is found.
``outage_lines_4_to_23`` runs the same checks except the third of a frame, with lines 4 to 23 lost and found at
line 24 (RESTART_LINES 4), 20 owed lines a lane in the 40 line periods left, through the memory model's default
ready rate and latency. It is not an outage of half a frame, so the specification's figure does not apply.

Not covered
-----------

The compression measurement against a JPEG-LS encoder is not run by the testbench. ``frame_number_repeat``
builds the frame numbers of an outage of 256 and of 65,536 frames into the stream rather than running that many
frames.

The loss tests run on the default build (LANES 8, MAX_BITS 16), and two of them at LANES 2. The reference model
has no timing, so most loss tests leave a lane time to write its owed lines before its next frame starts.
``owed_at_new_frame`` is the exception, and it checks the owed lines only as written whole or not at all.
``geometry_change`` changes BITS with the same FRAME, and the ``geometry_*`` tests of the ``decode_frames`` kind
change WIDTH, HEIGHT or BITS with the same FRAME and check each frame in its own geometry. A change of LANES
fails the receive checks. The testbench lets the old frame's writes settle before the new frame's first packet,
so a change of geometry while the old frame still has lines to write is not sent. The decoder is stopped only
with the link quiet, not while packets still arrive.

Color
-----

Three-component frames are tested at the same ports, with the same models and checks, against the reference
model's coding of all three modes. A color test programs FRAME_FMT.MODE and the bases of the three planes, and
stores each source plane at its own base with the shared stride and container, with random bits above BITS and
in the stride padding as for grayscale. The destination is read back plane by plane. Grayscale tests program no
color register and keep their register writes, files and checks.

Every test is built with COLOR 1 unless it names COLOR 0, and ``reg_reset`` checks BUILD.COLOR, FRAME_FMT.MODE and
the plane base registers of the build, which a COLOR 0 build leaves unmapped.

=====================================  ========================================================================
Check in a color test                  Rule
=====================================  ========================================================================
Packets                                Bit for bit equal to the model's, VERSION 2, in the order line, component,
                                       stripe; under rate control the model takes NEAR from each component 0
                                       header and fails when components 1 and 2 carry another
Destination                            Each plane equal to the model's reconstruction of its component, every
                                       sample within the NEAR of its stripe-line of its own source value, and
                                       zero error on locked stripes; nothing written beyond the lines
Context stores                         Encoder, decoder and model equal at every band end, which is after
                                       component 2 of the band's last line; a band starts only at component 0,
                                       and the RUNindex compared is component 2's
Counters                               ENC_LINES and DEC_LINES three a stripe-line; with link faults every
                                       counter and IRQ bit as the model's decode of the faulty stream, which
                                       also gives the state of every component-line in its plane
Receive classes                        VERSION 2 is a bad header in a COLOR 0 build, and in a COLOR 1 build when
                                       COMP is 3 or MODE is 0 or 3; the line order is counted in component-lines
Cover points                           Component, MODE, RAW and BAND of every color packet on either port, the
                                       transform's clamps and edge runs, and losses by component (see
                                       `Covergroups`_)
=====================================  ========================================================================

Loss and bit flips are given by packet index, and packet (3y + k) x LANES + s is component k of line y in
stripe s. A test whose frame must reach a case checks the model's packets first and does not run when the case
is not reached: ``color_checker_raw`` needs every component-line raw, ``color_raw_one_component`` exactly one raw
component-line of component 1 or 2, ``color_run_edge_c2`` a run of component 2 that reaches the stripe edge, and
``color_clamp_b8`` and ``_b16`` regular samples of components 1 and 2 whose prediction P'c + g(x) lies below 0 and
others above MAXVAL. The last two are read from the model's trace of the coding, with g(x) taken from the model's
reconstruction of component 0. For ``color_raw_last_code`` the script remakes component 0 of line 5 of a
16-bit noise frame in every stripe, searching the amplitude of its first SW - 1 samples until the line fits in
SW x BITS with a last sample equal to the one before it and is raw with the last sample at the far end of the
range. Since the samples before the last code the same in both frames, the line turns raw on its last code.
Components 1 and 2 of that line keep their differences to component 0, and the model must code them, so they
start from the contexts of the reset after the raw component-line.

The color classes of the frame generator, each with three planes of green, red and blue in components 0 to 2,
are overlay text and vector graphics in colors over a scene with a sky gradient, slowly varying chroma and
sensor noise, the same overlay on black, ramps in three directions, a flat color, full-range noise, low noise
shared in part by the components, a phantom tinted so that the components follow one another, and a
checkerboard of 0 and half scale in component 0 with the opposite phase in components 1 and 2. The directed
frames, made for a lane count, are blocks of component 0 at 0 under component 1 at MAXVAL and the reverse,
component 2 equal to component 0 plus a constant from a random column to the stripe edge or one sample before
it, colored columns on the two first and two last samples of every stripe over a scene, and smooth planes with
one noisy component-line.

=================================  ========================================================================
Test or group                      Purpose
=================================  ========================================================================
``color_loopback_*``               Every color class in MODE 1 and 2 at NEAR 0, and four classes at NEAR 1
                                   to 15 with stripes 3 and 4 locked, every other one with backpressure
``color_encode_*``, ``_decode_*``  Each side alone, two frames back to back
``color_clamp_b8``, ``_b16``       Largest differences, where the transform's prediction is clamped,
                                   stripes 0 to 3 at NEAR 0 and 4 to 7 at NEAR 15
``color_run_edge_c2``              Runs of component 2 under the transform that end at the stripe edge or
                                   one sample before it
``color_edges_l1``, ``_l8``        Edge content in every stripe at LANES 1 and 8
``color_raw_last_code``            Component 0 raw on its last code, components 1 and 2 after it
``color_raw_one_component``        One raw component-line in a coded frame
``color_checker_raw``              Every component-line raw
``color_loss_c0_band_end``         Component 0 lost on the last line of a band, the next band decoded
``color_loss_c2_band_end``         The last component-line of a band lost, the next band decoded
``color_loss_c1``                  A lost component-1 packet, and a flipped bit in another one
``color_packet_cut_extend``        MODE 1 at LANES 4: a component-0 and a component-1 packet cut short and
                                   a component-2 packet overrun, each discarded as a bad header
``color_malformed_payload``        MODE 2 at LANES 4: a payload of each component cut short in mid-band
                                   with LENGTH and the CRC to match, so the lane finds it malformed
``color_stop_mid_frame``           MODE 2 at LANES 4: the link ends inside component 1 of line 6 and the
                                   decoder is stopped, so the lanes owe components 1 and 2 of that line, or
                                   component 2 alone, and the rest of the frame
``color_near_change_xform``        Rate control moving NEAR between stripe-lines under the transform
``color_rate_m1_budget``           Rate control in MODE 1 over two frames, V replayed from the LENGTH of
                                   every component-line with three budgets a stripe-line
``color_rate_m2_frames_l4``        Rate control under the transform at LANES 4, one band a frame, V kept
                                   from the first frame to the second
``color_rate_m2_watermark``        Rate control under the transform with a watermark of 8 beats and the
                                   transmit port stalled 70% of cycles, so that the beats waiting alone
                                   move NEAR
``color_flip_fields_m1``, ``_m2``  Flipped bits in COMP, MODE, VERSION, BAND, P0 and the trailer of color
                                   packets, where a flip that breaks a header check counts as a header
                                   error only
``color_cut_extend``               Color packets whose ``rx_tlast_i`` comes early or late, under the
                                   transform
``color_loss_runs``                Lost component-lines of every component in three bands of most lanes,
                                   behind slow writes, so that runs of owed component-lines pile up
``color_backpressure_m*``          Two frames with the transmit port stalled 90% of cycles, receive gaps of
                                   90% and the memory ready 10% of cycles
``color_mode_mix_all``             MODE 1, 2, 1, 0 and 2 back to back on both sides, color to color
                                   included
``color_mode_inflight``            MODE 2, 0, 1 and 2 back to back, the registers of each frame written
                                   while the frame before it is coded, every packet against the model's
``color_gray_mix``                 Grayscale, color and grayscale frames back to back on both sides, each
                                   checked in its destination before the next
``color_mode_switch_mid_frame``    The decoder alone, with one frame number and MODE changing from 1 to 2
                                   at line 6 and back to 1 at line 12, so that each new frame starts on
                                   the MODE alone, once mid-band
``color_stop_mid_line``            The decoder alone, disabled after component 1 of line 9 in four stripes
                                   and component 0 in the others, then packets sent to it while disabled
``color_encoder_restart``          The encoder disabled after two color frames and started again with
                                   another NEAR, lock mask and band length
``color_encoder_reenable``         CTRL.ENC_EN cleared and set again in the middle of a MODE 1 frame
``color_reenable_to_gray_even``    As ``encoder_reenable_config_even``, from a MODE 2 frame 0 to a
                                   grayscale frame of 8 bits, the registers written before the
                                   re-enable
``color_reenable_from_gray_odd``   As ``encoder_reenable_config_odd``, from grayscale frames 0 and 1 to
                                   a MODE 1 frame of 12 bits, the registers written after the re-enable
``color_mode3_refused``            MODE 3 stops the encoder with CFG_ERR before any read
``color0_refuses``                 COLOR 0: a color FRAME stops the encoder with CFG_ERR before any read,
                                   and color packets are counted in HDR_ERRORS with nothing written
``color0_gray_after``              COLOR 0: after a refused color FRAME and the color packets discarded on
                                   the receive side, a grayscale frame coded and decoded exactly, with
                                   HDR_ERRORS still the count of the color packets
``gray_reserved_bits``             Grayscale packets with bits [61:58] of header beat 0 set and the CRC
                                   made to match, decoded as grayscale packets by a COLOR 1 build
``color_reset_mid``                Reset during a color frame, then a clean color frame
``random_color_*``                 Color loopbacks with every setting drawn from the seed, MODE 1 or 2; the
                                   first four in the quick group, forty in all
``perf_color_*``                   Full-width 64-line color frames of each class under the transform,
                                   memory latency 20 to 100: cycles a sample per lane with every line at
                                   once (``_encode``, ``_decode``), and latency per line at the 1,851-cycle
                                   pace (``_latency``) against 3,702 cycles
=================================  ========================================================================

A color test that fails is listed in ``dv/known_failures.txt`` with its reason. A listed test that cannot run,
for example because the reference model codes no color, fails the run like any test that cannot run. In the run of ``make coverage`` that gave the figures of `Coverage`_, every color test of
its builds passed in the second simulator.

Reference model
---------------

The reference model is a C99 program in ``dv/model``, written from *Frogbit-LS bitstream specification* and
*Frogbit-LS interface specification* without reference to the RTL. The library ``fbref.c`` codes and decodes
stripe-lines, builds whole frames into packets exactly as they leave the transmit port, and decodes a packet
sequence with losses into frames and counters. The program ``fbref`` wraps the library for files, and
``fbref_dpi.c`` exposes it to a SystemVerilog testbench through DPI-C, with the matching imports in
``fbref_dpi.svh``. ``make -C dv/model`` builds ``build/model/fbref`` with ``-O2``, and
``make -C dv/model test`` runs the self-tests, whose last line is ``N passed, N failed``.

Commands
~~~~~~~~

==========================================================  ======================================================
Command                                                     Effect
==========================================================  ======================================================
``fbref encode --cfg CFG --in FRAMES --out PACKETS``        Codes every frame of FRAMES into packets in transmit
                                                            order
``--recon FILE``                                            Also writes the encoder's reconstructed frames
``--ctxdump FILE``                                          Also writes the encoder's context stores at every band
                                                            end
``--near-from PACKETS``                                     Takes the NEAR of every stripe-line from the headers
                                                            of a packet file, for runs with rate control enabled
``--near-map FILE``                                         Takes the NEAR of every stripe-line from a text file of
                                                            frames x HEIGHT x LANES numbers in line order
``--counters FILE``                                         Also writes ``frames``, ``packets`` and ``raw_lines``
``--trace FILE``                                            Also writes every pixel's coding step, one a line, as
                                                            ``fbref line`` prints them
``fbref decode --in PACKETS --out FRAMES``                  Decodes a packet file, with losses and errors, into
                                                            frames
``--counters FILE``, ``--lines FILE``, ``--ctxdump FILE``   Also writes the counters, the state of every
                                                            stripe-line and the decoder's context stores
``--geometry FILE``                                         Also writes the frame number, WIDTH, HEIGHT, BITS and
                                                            LANES of every decoded frame, one frame a line
``--ends FILE``                                             Also writes, for every decoded frame, whether it has
                                                            ended, whether the fourth decoder frame start after
                                                            it ended it, and the mask of lanes that left it
``--lanes N``, ``--max-bits N``                             The build's LANES and MAX_BITS for the header checks
``--stop``                                                  The decoder is disabled after the last packet, so the
                                                            rest of every lane's current frame is concealed
``fbref line --bits B --near N --pixels P,P,...``           Codes one stripe-line and prints every pixel's coding
                                                            step and the payload bits (``--above`` gives the row
                                                            above, by default the band-start constant)
``fbref selftest [-v]``                                     Runs the self-tests
==========================================================  ======================================================

Without ``--near-from`` or ``--near-map``, locked stripes are coded at NEAR 0 and the others at the NEAR ceiling,
which is the device's behaviour with rate control disabled.

Files
~~~~~

The configuration file has one ``key value`` pair a line (``key = value`` also works, ``#`` starts a comment):

=================  ========  =========================================================
Key                Default   Meaning
=================  ========  =========================================================
width, height      none      Frame size in pixels
bits               8         Bits per pixel B
lanes              8         LANES
t1, t2, t3         0         Threshold registers, 0 selects the default
restart_lines      16        RESTART_LINES, 0 for one band a frame
near_ceiling       0         NEAR.CEILING
lock_mask          0         NEAR.LOCK, bit s locks stripe s
frame_number       0         Frame number of the first frame, incremented per frame
=================  ========  =========================================================

A frame file is either a binary PGM (P5, one frame, 8-bit or big-endian 16-bit samples) or raw 16-bit
little-endian pixels in raster order, holding one or more frames back to back. Decoded and reconstructed frames
are written raw in the same way.

A packet file holds one 128-bit beat a line as 33 hexadecimal digits: the first digit is ``tlast`` (0 or 1) and
the other 32 are ``tdata[127:0]``, most significant first. ``$readmemh`` therefore loads it into an array of
``logic [128:0]``. On reading, blank lines, underscores and ``//`` comments are ignored, and the file must end on
a beat with ``tlast``.

The decoder's counters file has one ``name value`` pair a line: ``frames``, ``lines_decoded``, ``lines_written``
(decoded and concealed, as DEC_LINES counts them), ``crc_errors``, ``header_errors``, ``lost_lines``,
``concealed_lines``, ``raw_lines``, ``decode_errors`` (always 0 for packets made by a conforming encoder) and
``near_max_seen``. The lines file has one line per stripe-line of every decoded frame: frame number, line,
stripe, NEAR (-1 if not decoded) and status (0 decoded, 1 concealed, -1 never written because the stream ended
or the lane started a new frame first).

Context store dumps
~~~~~~~~~~~~~~~~~~~

A dump is written for every stripe at the end of every band, after the band's last line, with the encoder's lines
prefixed ``enc`` and the decoder's ``dec``. Every line gives frame number, stripe and the band's last line, then:

=============================================  ==================================================
Line                                           Contents
=============================================  ==================================================
``ctx F S Y bank row valid A B C N``           One of the 364 used addresses, bank 0 to 8 and row
                                               0 to 40
``ri F S Y type valid A N Nn``                 Run-interruption context 0 or 1
``runindex F S Y value``                       RUNindex
=============================================  ==================================================

A context is valid when it has been updated since the last reset. An invalid context is printed with zero
fields, since its contents are the initial values that a read after the reset returns. After a raw last line
every context shows invalid and RUNindex 0, because the reset at the end of the raw line has taken effect. The
encoder and decoder dumps of the same band are identical line for line once the prefix is removed, and the
testbench compares the device's stores with them in the same terms, equal valid bits and equal fields where
valid, on every band that does not end on a raw line (see `Context store check`_). The decoder writes a band's
dump only when it decoded the whole band.

DPI-C
~~~~~

``fbref_dpi_config`` takes the configuration fields as arguments and clears the frame. ``fbref_dpi_set_pixel``
or ``fbref_dpi_load_frame`` fills it, ``fbref_dpi_set_near`` optionally fixes the NEAR of stripe-lines, and
``fbref_dpi_encode_frame`` codes it and returns the packet count. ``fbref_dpi_next_beat`` then returns the beats in
transmit order as four 32-bit words (word 0 is ``tdata[31:0]``) and ``tlast``, and ``fbref_dpi_recon_pixel``
returns the encoder's reconstruction. On the decoder side ``fbref_dpi_rx_beat`` collects received beats,
``fbref_dpi_rx_decode`` decodes them, and ``fbref_dpi_dec_pixel``, ``fbref_dpi_dec_line_status`` and
``fbref_dpi_counter`` return the result.

Self-tests
~~~~~~~~~~

==============================================  ============================================================
Test                                            Check
==============================================  ============================================================
Constants                                       RANGE, qbpp, LIMIT, INITIAL_A and default thresholds at
                                                chosen B and NEAR, context row numbering
CRC-32                                          "123456789" gives 32'hCBF43926
Golomb codes                                    Bit strings worked out by hand, the escape boundary and the
                                                64-bit escape at B = 16
Run mode                                        A flat line codes in zero bits and leaves RUNindex 6, a run
                                                interrupted at the stripe edge, the two worked examples of
                                                the bitstream specification with their bits, reconstruction
                                                and final contexts
Header                                          Field positions byte by byte, pack and unpack
Round trips                                     Every B from 8 to 16 with every NEAR from 0 to 15 on five
                                                kinds of random frame, with lock masks, and NEAR changing
                                                every line at B = 8, 12 and 16: decoded frames equal the
                                                encoder's reconstruction, every pixel is within its line's
                                                NEAR (exact at NEAR 0), and the encoder and decoder context
                                                dumps are identical
Corners reached                                 The round trips must reach escapes, the decoder's modulo wrap,
                                                halving of both context kinds, both interruption types,
                                                end-of-line runs, empty payloads and raw lines
Checkerboard                                    A half-scale checkerboard sends every line raw and decodes
                                                exactly
Losses                                          A lost packet, a corrupted packet, a frame cut short, an
                                                encoder restart, header errors, with concealed pixels and
                                                counters checked against values worked out from the loss rules
Loss rules                                      A loss revealed by a band start resumes there, one line lost on
                                                every lane, the last line lost at RESTART_LINES 0 (never
                                                written, lost only), frame numbers that repeat in their low 8
                                                and in all 16 bits, the decoder stopped with two lanes at
                                                different lines, and a payload that passes its CRC but has a
                                                bit after its last pixel
Packet files                                    Write and read back
==============================================  ============================================================

A checkerboard of 0 and MAXVAL does not force raw lines: modulo reduction turns its errors of plus or minus
MAXVAL into errors of one, and its lines code in well under half their raw size. Tests that need raw lines use
a checkerboard of 0 and 2^(B-1), or noise.

Compression measurement
-----------------------

The compression target is measured by ``make compression`` against the JPEG-LS encoder of ffmpeg. Every
full-width 8-bit frame of the test frame generator (3840 x 64) is coded at NEAR 0 with LANES 8, once with
RESTART_LINES 16 and once with RESTART_LINES 0, which gives one band a frame. The payload of a frame is the sum
of the LENGTH fields of its 512 packets, so header beats, padding and trailers are not counted. The JPEG-LS
figure is the scan data of ffmpeg's output for the same frame, from the end of the SOS segment to the EOI
marker, so markers and marker segments are not counted either. A frame meets the target when its payload is
at most 105% of that figure. A miss is printed and listed in the known issues, and does not fail the run.

The packets come from the reference model. The top-level tests compare the device's packets with the model's
bit for bit, so the model's sizes are the device's wherever those tests pass. With ``--packets DIR`` the
script measures packet files captured from the device instead, named ``FRAME_restart16.hex`` and
``FRAME_restart0.hex`` in the packet file format of `Files`_.

Before a frame is counted, its measurement is checked:

* every packet has SYNC, VERSION, NEAR 0 and the frame's WIDTH, HEIGHT, BITS and LANES, a beat count that
  agrees with LENGTH, and BAND exactly on the lines where a band starts,
* every stripe-line of the frame is present exactly once,
* the reference model decodes the packets to the source frame exactly, with no error counted,
* the JPEG-LS file has NEAR 0 in its scan header and ffmpeg decodes it to the source frame exactly.

A missing model, generator or ffmpeg, a failed check or a crash fails the run with exit status 1.

The full-width 8-bit color frames of every color class are reported after the grayscale table, with no
target. Each is coded at NEAR 0 with RESTART_LINES 16 in MODE 1 and in MODE 2, every packet is checked for
VERSION 2, its MODE and its place in the order line, component, stripe, and the model decodes both packet sets
to the source planes exactly. ffmpeg's JPEG-LS encoder codes the same frame as rgb24 in its default settings,
and its scan data is checked and decoded back as for grayscale. The report gives the payload bytes of both
modes, the JPEG-LS scan bytes, and the ratios of MODE 2 to MODE 1 and to JPEG-LS. A reference model that does
not code color leaves the report out with that reason printed, and the grayscale part keeps its exit status.

On the model's packets, ``make compression`` gives these payload bytes for the color frames:

===========================  ========  ========  ===========  ===========  =============  ===========
Frame                        MODE 1    MODE 2    JPEG-LS RGB  MODE 2 / 1   MODE 2 / JLS   Raw 1 / 2
===========================  ========  ========  ===========  ===========  =============  ===========
color_overlay_full_b8        203090    215031    198906       1.059        1.081          0 / 0
color_overlay_black_full_b8  8525      8858      9735         1.039        0.910          0 / 0
color_ramp_full_b8           56892     59284     57473        1.042        1.032          0 / 0
color_flat_full_b8           0         0         1580         -            0.000          0 / 0
color_noise_full_full_b8     737280    737280    784567       1.000        0.940          1536 / 1536
color_noise_low_full_b8      425630    382044    423741       0.898        0.902          0 / 0
color_phantom_full_b8        295169    243551    282589       0.825        0.862          0 / 0
color_checker_full_b8        737280    727864    824435       0.987        0.883          1536 / 1472
===========================  ========  ========  ===========  ===========  =============  ===========

The transform gains where the components follow one another (the tinted phantom, the shared noise) and costs a
few percent where they do not (the overlays and ramps, whose components differ by design).

The table gives payload bytes at each restart setting, the JPEG-LS scan bytes, the ratio of the two and the
number of stripe-lines sent raw. It was measured on the model's packets.

===========================  ========  ========  ========  ==========  =========  ==========
Frame                        RL 16     RL 0      JPEG-LS   Ratio 16    Ratio 0    Raw 16 / 0
===========================  ========  ========  ========  ==========  =========  ==========
overlay_black_full_b8        6453      6656      6485      0.995       1.026      0 / 0
overlay_ramp_full_b8         13292     12117     11938     1.113 miss  1.015      0 / 0
flat_zero_full_b8            0         0         13        0.000       0.000      0 / 0
flat_mid_full_b8             0         0         529       0.000       0.000      0 / 0
flat_max_full_b8             0         0         526       0.000       0.000      0 / 0
ramp_h_full_b8               13925     12973     12604     1.105 miss  1.029      0 / 0
ramp_v_full_b8               29306     30567     32266     0.908       0.947      0 / 0
noise_full_full_b8           245760    245760    262028    0.938       0.938      512 / 512
noise_low_full_b8            137399    135705    135197    1.016       1.004      0 / 0
phantom_full_b8              98654     96013     93038     1.060 miss  1.032      0 / 0
checker_full_b8              245760    245760    262098    0.938       0.938      512 / 512
checker_full_scale_full_b8   32684     31355     33019     0.990       0.950      0 / 0
rawmix_full_b8               114765    118081    116340    0.986       1.015      192 / 200
checker8_full_b8             23740     24510     24911     0.953       0.984      0 / 0
runedge_full_b8_l8           183302    185323    180353    1.016       1.028      160 / 166
===========================  ========  ========  ========  ==========  =========  ==========

Three frames miss the target at RESTART_LINES 16 and none at RESTART_LINES 0. Packets captured from the device
have not been measured yet.

Cost of bands
~~~~~~~~~~~~~

The script also prints, for every frame, the payload at RESTART_LINES 16 less the payload with one band a frame,
split by the line's position in its band. The figures below are bytes from that table.

===========================  ==========  ==========  =========  ==========
Frame                        Extra       First line  Lines 1-3  Lines 4-15
===========================  ==========  ==========  =========  ==========
overlay_ramp_full_b8         1176        1440        -11        -253
ramp_h_full_b8               952         992         -40        1
phantom_full_b8              2641        1794        977        -129
===========================  ==========  ==========  =========  ==========

On the two ramps nearly all the extra payload is the band's first line. Its row above is the constant P0, so the
gradients of the first line measure only the distance of Ra from P0, the line is coded pixel by pixel with
contexts that are still at their initial values, and no run forms, while the same line coded under a real row
above is mostly runs. On the phantom about two thirds is the first line and the rest is the start-up of the
contexts on the next three lines.

Two changes were tried on a copy of the reference model, measured with this script and not kept:

* Other initial context values: initial A of max(2, (RANGE + 32) / 128), with and without a floor of 1,
  RUNindex starting at 2 or 4 after a reset, and four rules that raise the initial A of a context with its
  largest quantized gradient. The best rule for the phantom (initial A doubled for each gradient level above 1)
  gives 97,628 bytes (1.049 of JPEG-LS), but it makes the two ramps, the overlay on black and the full-scale
  checkerboard larger. The uniform changes shrink the three frames that miss by 0.9% at most and make the
  low-amplitude noise up to 3.6% larger.
* The band's first line coded in one dimension, with Rb, Rc and Rd all equal to Ra, so that it is coded in run
  mode with run-interruption pixels. The overlay on a ramp falls to 11,215 bytes (0.939) and the horizontal ramp
  to 12,651 bytes (1.004), but the phantom only to 98,566 bytes (1.059), and the low-amplitude noise grows by
  1,722 bytes and the full-scale checkerboard by 2,456 bytes.

Neither change was adopted, because each makes some frames larger. The three misses are listed in the known
issues with the figures of the table above.

Formal proofs
-------------

Five properties that simulation reaches only by chance are proved with SymbiYosys at small sizes. Each
harness in ``dv/formal`` drives the unit's inputs freely within the unit's port contract, keeps a sequential
reference beside it and asserts that the two agree. One arbitrary context or packet position, held constant
through a run, stands for all of them, so a reference holds a single context. ``make formal`` runs every proof
and prints one ``PASS`` or ``FAIL`` line each and a closing count. An undecided proof, a time-out or a tool
error is a failure. The whole set took 7 minutes in the last run, on a machine shared with simulations, of
which the two decoder-lane tasks took 58 s.

==========  ===================================  ==============================================  =========
Proof       Unit, size and tasks                 Property                                        Result
==========  ===================================  ==============================================  =========
ctxmem      ``fb_ctxmem`` with its 9 x 41        The row in view equals a plain array in which   Unbounded
            contexts, MAX_BITS 8 (``bits8``)     every write lands at once, with a write to
            and 16 (``bits16``)                  that row shown in its own cycle. A reset or a
                                                 clear returns every context to its initial
                                                 value, with initial A from the bitstream
                                                 specification. The run interruption contexts
                                                 and RUNindex follow their writes the same way.
ctxloop     ``fb_ctx_loop``, MAX_BITS 8,         Every regular pixel updates its context from    Unbounded
            without the color transform          the value left by all earlier pixels in
            (``prove``) and with it, as the      order, and its prediction used the C of that
            COLOR 1 build has it (``xform``),    value and the residue of that C. This covers
            with the store reduced to the        hits forwarded from the update and write
            contract proved above                stages, a halving in the forwarded update,
                                                 stalls, flushed and kept pixels, and clears.
ctxcolor    ``fb_ctx`` at COLOR 1 and MAX_BITS   From the third cycle of a component-line on,    Unbounded
            8, with its store and RUNindex       the store holds the RUNindex of the line's
            swap, and the sequencer, walker,     component, as an array of three RUNindex
            loop and run unit cut off            values written only by lines of their own
            (``prove``)                          component would. A clear resets all three, in
                                                 any cycle of the swap. The contexts and the
                                                 run interruption contexts equal the plain
                                                 store of ``ctxmem`` whichever component wrote
                                                 them, so the three components share one set.
dlanecolor  ``fb_dlane`` at COLOR 1 and          Inside a decoded component-line the store       Unbounded
            MAX_BITS 8, with its RUNindex        holds the RUNindex of the line's component,
            registers, the store and the J       from the cycle after the start, or after the
            values beside it, and the            clear when the line begins with a reset, and
            sequencer, line fields, line         the J values of that RUNindex and of the next
            state machine and run unit cut off   one. The reference is an array of three
            (``prove``)                          RUNindex values that a line beginning with a
                                                 reset sets to 0 and that a run writes only
                                                 for its own component. The clear comes
                                                 exactly one cycle after the start of such a
                                                 line.
txmux       ``fb_txmux`` with LANES 1, 2, 4      Every beat leaves once, in the order line,      Unbounded
            and 8 (``lanes1`` to ``lanes8``),    component, lane, with its own TLAST. Component
            packets of 1 to 3 beats, each line   0 of line n leaves from lanes 0 to LANES-1,
            grayscale or color as chosen         then components 1 and 2 if the line is color,
            freely at reset                      then line n + 1. Only the lane in turn sees
                                                 ready. TDATA and TLAST hold under backpressure
                                                 and a packet has no gap. A beat offered by the
                                                 lane in turn is taken in the same cycle
                                                 whenever TREADY is high, except in the first
                                                 cycle after reset. The line event follows each
                                                 last beat by one cycle, and the frame event
                                                 the last beat of lane LANES-1 that ends a
                                                 frame, which is the last component of its
                                                 line.
==========  ===================================  ==============================================  =========

``fb_ctxmem`` has no COLOR parameter, and the transmit mux has neither COLOR nor a component count of its own,
so their proofs hold for both builds. Each beat in the mux proof carries its lane, line, component, beat index
and flags, so a lost, repeated or reordered beat or component shows as a wrong tag. The lines of the harness
are grayscale (one packet a lane) or color (three packets a lane) in a pattern fixed at reset, so the proof
covers frames of either kind and a change of kind from line to line.

The unbounded results are k-induction proofs. Their base case checks 4 (store, loop, context stage and decoder
lane) and 8 (mux) cycles from reset, and a fault that needs more cycles to show fails the induction step
instead, which counts as a failure too. The induction holds with helper assertions that tie the unit's
registers to the reference, and each of them is proved as well. Cover tasks (``ctxmem cover``, ``ctxloop
cover``, ``ctxloop coverxform``, ``ctxcolor cover``, ``dlanecolor cover``, ``txmux cover4``) show that the
assumptions leave the interesting cases reachable: a write forwarded beside a read of its row after a clear, a
forwarded halving, hits from the update and the write stage in one cycle, with the transform a forwarded hit on
a pixel whose neighbours are negative differences, a nonzero RUNindex swapped in over another, a clear while a
waiting component holds a nonzero RUNindex, three components holding three different nonzero RUNindex values, a
context written in a line of one component and read in a line of another, a nonzero RUNindex of each component
swapped into the decoder lane's store over another value, a clear of the decoder lane while all three
components hold nonzero RUNindex values, two whole lines through four lanes, component 2 of a color line ending
a frame, a stall inside a packet, and a frame event. Each harness was also run against a copy of its unit with
a planted one-line fault, and every one of these runs failed:

- store and loop: a hit missed in the store, a stale C on a forwarded hit, a wrong threshold for the halved
  bias, and with the transform a hit on the write stage ignored;
- context stage: a clear that leaves the waiting RUNindex values, component 0's value swapped in for
  component 2, the outgoing value saved in the incoming component's place, and no swap when a clear lands in
  the cycle that saves;
- decoder lane: component 1's value swapped in for component 2, a clear that leaves the saved values, every
  RUNindex write saved as component 0's, and a clear after every line start;
- mux: a beat dropped under backpressure.

The proofs rest on these choices.

- The store is held to its port contract. A read of a row puts that row in view from the next cycle until the
  next read, a write shows in the view in its own cycle, and a write in a clear cycle is dropped.
- The loop proof leaves the scaled error, the reconstructed value and its residue, and the exact-division
  product free, because forwarding must not depend on them. Both sides use the unit's own update arithmetic,
  so its agreement with the bitstream specification is left to the reference-model tests. With the
  transform, the neighbour differences, the words of component 0 and their residues are free over their
  whole width as well.
- After a reset or a clear, the loop proof lets the watched context hold any well-formed value (N from 1 to
  64, B from -N + 1 to 0), which makes a halving reachable at once. NEAR, BITS and the thresholds may change
  whenever the loop is empty, so contexts that persist across a change of NEAR are covered.
- The loop proof assumes that contexts are cleared only with the loop empty, the write stage at the latest
  writing in the clear cycle, where the store drops it. The encoder lane's sequencer gives this by leaving a
  line only after an advance that empties the write stage. ``busy_o`` of the loop does not include the write
  stage, so a future sequencer must keep this rule.
- The context-stage proof cuts every signal that the sequencer, the loop and the run unit drive into the
  store and the swap, and leaves it free: the line start and component, the clear with its B and NEAR, the
  row read, the context and run interruption writes, and the RUNindex write. The logic behind the cut is
  removed. The proof assumes three rules of these signals: the component changes only in the cycle after a
  line start, line starts are at least three cycles apart, and the RUNindex is written only after the first
  line start since reset and never in the two cycles after a line start, while the swap is under way. Clears
  and context writes may come in any cycle. The RUNindex is read only by runs, which start after the line
  head, and ``fb_ctx_chk`` asserts that the swap lands inside the head with no run in flight.
- The decoder-lane proof cuts the signals that the sequencer, the line fields, the line state machine and the
  run unit drive into the lane's RUNindex registers and store, and leaves them free. These are the line start
  and close, the component, color, raw and reset fields, and the run unit's RUNindex write with its value. The
  clear stays the line state machine's own register, fed by the free line start and reset field. The logic
  behind the cut is removed, and the J tables are mapped to logic so that the induction step cannot start
  them with other contents. The proof reads the whole RTL file list, so units that it removes may change
  without an edit to it. It assumes five rules of the free signals. A line starts only after the last one has
  closed, with component 0 to 2, and a grayscale line is component 0. The fields hold from the start to the
  close. A line whose color flag differs from that of the line before begins with a reset, because a frame
  begins with a band. The RUNindex is written only inside a line that is not raw, and never in the cycle after
  its start, when the clear may land. Components, raw lines and resets may otherwise follow each other in any
  order. ``fb_dlanecolor_fv_chk`` asserts these rules in simulation, and also that the run unit is idle in
  the first two cycles of a line, so that nothing reads the store before the clear has landed.
- The mux proof assumes two rules of each lane: it holds an offered beat until the beat is taken, and it sends
  a started packet without gaps. The packer's read side feeds its output queue one beat a cycle from the
  first beat on, which gives the second rule. The checker asserts both at every lane in simulation. The mux
  does not count beats, so packets of 1 to 3 beats cover its packet logic.

The same properties are written as concurrent assertions in bound checkers, which also assert the assumptions
above, and run in the simulator.

=========================  ================  ============================================================
Checker                    Bound into        Run with
=========================  ================  ============================================================
``fb_ctxmem_fv_chk``       ``fb_ctxmem``     The context store unit test, and any test that holds the
                                             store. It keeps a full 9 x 41 reference store.
``fb_ctx_loop_fv_chk``     ``fb_ctx``        The encoder context unit test, which reaches several hundred
                                             forwarded halvings a run.
``fb_ctxcolor_fv_chk``     ``fb_ctx``        The encoder context unit tests, both color modes and the
                                             COLOR 0 build among them, and every top-level test. It keeps
                                             the RUNindex of each component.
``fb_dlanecolor_fv_chk``   ``fb_dlane``      The decoder lane unit tests, grayscale and color, and every
                                             top-level test. It keeps the RUNindex of each component.
``fb_txmux_fv_chk``        ``fb_txmux``      ``tb_fb_txmux_fv``, random packets on every lane with random
                                             pauses and backpressure and a reset in mid-traffic, at LANES
                                             1, 2, 4 and 8, through frames of random mode and height.
=========================  ================  ============================================================

Not proved: the decoder lane's loop, the sequencers' timing of the line start, the line fields and the RUNindex
writes (asserted in simulation only), and the update, prediction and transform arithmetic themselves.

Mutants
-------

Thirty-six deliberate test bugs of one changed line each are listed in ``dv/mutants/mutants.tsv``, with the
line's old and new text and the test that must catch the bug. ``make mutants`` runs ``dv/mutants/run.py``,
which applies each row, and the probe ``p1`` of ``dv/mutants/probes.tsv``, to a copy of the RTL and runs the
row's unit or top-level test in that copy. A line that has moved is found by its text when that text is unique
in its file. A mutant is caught when its test fails. A build error or a time-out is no catch, but the
testbench's cycle watchdog is one. A mutant that its test does not catch passes only when it is proved
equivalent by the script that ``dv/mutants/equivalent.txt`` names, or is waived in ``dv/mutants/waivers.txt``
with its reason. At most two may be waived. A survivor listed in ``dv/mutants/known_survivors.txt`` counts as
failed without failing the target. The last line gives the two counts, ``N passed, N failed``.

``dv/mutants/draw.py`` draws the rows with shuf from a random source made from a seed. Each drawn line gets
the first operator of a fixed list that applies to it, and a line that names a handshake, a state, a count or
a condition counts as control logic. Rows 1 to 30 were drawn per unit, half of each unit's rows from control
logic, for units that had no rows yet. Rows 31 to 38 were drawn with ``--diff b585307`` from the lines that
three-component color added or changed, with the default seed, one row for each unit spec below. Generate
conditions on parameters alone and lines that a row already holds are left out of such a draw, and the same
command run again adds no row. The test of each row was chosen from the drawn line before any row was run,
as the fastest unit test whose stimulus reaches that line. The table with these rows was committed before any
of them was run.

=======  =======  ===================================================================  ====================
Unit     Kind     Files                                                                Test
=======  =======  ===================================================================  ====================
ctx      control  ``fb_ctx``, ``fb_ctx_walk``, ``fb_ctx_loop``, ``fb_ctx_recon``,       ``ctx_color0``
                  ``fb_ctx_seq``
run      control  ``fb_run``                                                           ``ctx_color_m2``
dlane    control  every ``fb_dlane*`` file                                             ``dlane_color_loss``
dlane    data     every ``fb_dlane*`` file                                             ``dlane_color_loss``
linebuf  data     ``fb_linebuf``, ``fb_linebuf_banks``                                 ``linebuf_rows``
rdma     control  ``fb_rdma``, ``fb_rdma_burst``, ``fb_rdma_seq``                      ``rdma_color0``
wdma     data     ``fb_wdma``, ``fb_wdma_setup``                                       ``wdma``
rxparse  data     ``fb_rxparse``                                                       ``rxparse_color0``
=======  =======  ===================================================================  ====================

The changed lines of the receive parser held no control line that an operator applies to, so the fourth
control row went to the run unit.

Row 21, a fault in the context walker's left neighbour above, left the table when the color transform rewrote
its line, and row 5, a fault in the read master's credit of the next frame, when the credits of frames ahead
replaced that line. Every row names the current number of its line, since a line whose text is not unique in
its file cannot be found by its text. A runner reports such a row as gone and fails.
Each mutant's copy is removed once its outcome is known, and its log keeps its first and last 2,000 lines,
because a caught mutant can print an error every cycle.

================  ============================================  ====================================
Mutants           Result                                        Record
================  ============================================  ====================================
33 of the 36      Caught by their tests                         Last column of the table
Mutants 29, 37    Proved equivalent to the design               ``dv/mutants/equivalence/``
Mutant 20         Not observable, waived                        ``dv/mutants/waivers.txt``
Probe ``p1``      Caught, with the store checker's message      ``dv/mutants/probes.tsv``
================  ============================================  ====================================

The eight rows drawn on the color lines gave these results. The time is the wall-clock time of
``run.py --only`` with one job for that row alone, including the copy of the tree and, for mutant 37, its
proof.

====  =======  ========================  =======  ===============================  ===========================  ========
Id    Unit     Line                      Kind     Test                             Result                       Time (s)
====  =======  ========================  =======  ===============================  ===========================  ========
31    ctx      ``fb_ctx_seq.v`` 231      control  ``ctx_color0``                   Caught                       19.3
32    run      ``fb_run.v`` 463          control  ``ctx_color_m2``                 Caught                       8.5
33    dlane    ``fb_dlane_seq.v`` 323    control  ``top:color_malformed_payload``  Caught                       25.5
34    dlane    ``fb_dlane_rec.v`` 102    data     ``dlane_color_loss``             Caught                       7.9
35    linebuf  ``fb_linebuf.v`` 407      data     ``linebuf_rows``                 Caught                       1.4
36    rdma     ``fb_rdma_burst.v`` 206   control  ``rdma_color0``                  Caught                       6.6
37    wdma     ``fb_wdma_setup.v`` 275   data     ``wdma``                         Survives, proved equivalent  14.5
38    rxparse  ``fb_rxparse.v`` 131      data     ``rxparse_color0``               Caught                       1.5
====  =======  ========================  =======  ===============================  ===========================  ========

Row 33's test is a top-level test written for its case, because ``dlane_color_loss`` does not catch it.

Together the eight rows add 85 s of simulation to ``make mutants`` when they run one after another, and less
with the target's parallel jobs. Every catch is a data or protocol check of its testbench, and none is a
watchdog.

Mutant 29 sets the reset value of the busy flag in the decoder lane's run unit (``index_busy_q`` of
``fb_dlane_run``) to 1. The run's remaining length is 0 after reset, so the flag clears in the first cycle,
and the lane reads it only in its done state, which it cannot be in during that cycle. Its proof builds two
copies of the whole decoder lane (``fb_dlane`` at LANES 8 and MAX_BITS 16), one of them with the mutant line,
which is found by its text in the reset branch. Yosys flattens each copy, turns its memories into registers
and cuts every register into an output, its value, and an input, the value that its logic reads. The miter
feeds the registers of the design's copy to the logic of both copies, except the busy flag, which each copy
keeps. It asserts that every output and every register of the mutant's copy equals the design's in every
cycle, the busy flag excepted while reset is asserted and in the first cycle after it. Reset is asserted in the
first cycle and is free after that, and registers without a reset start from the same arbitrary value in both
copies. Equal state is then an induction invariant, and SymbiYosys proves it by k-induction of depth 3, so the
result is unbounded. Before the proof, cells that are identical on identical signals are merged, registers
included, which leaves the solver little more than the busy flag's cone. The merge also joins two registers
of one copy that load the same value every cycle, so these start equal as well. The proof takes about three
minutes.

The proof was seen to fail where the copies differ. The script takes another mutant of the lane as its second
argument. Against mutant 28, in the same file and caught by the ``dlane`` test, the base case holds and the
induction step fails, so the script reports the mutant as not proved and exits with 1. With the busy flag's
exception taken out of the miter by hand, the proof of mutant 29 fails in the base case, where the two flags
differ during reset. eqy was also run on the run unit alone, with its SymbiYosys strategy at depth 10, and it
finds the partition of the busy flag not equivalent. It proves each partition for every value of the registers
that it has matched between the copies, not from reset, so a change of a reset value alone cannot pass it.

Mutant 37 loads the write master's component register (``comp_q`` of ``fb_wdma_setup``) with 3 in place of 0
for a grayscale line. The register only selects the destination base, and 3 falls to the default branch,
which is the base of component 0, so every address stays the same. Its proof ``m37.sh`` follows that of
mutant 29 on two copies of ``fb_wdma_setup`` at its default parameters (LANES 8, ADDR_W 32, COLOR 1). Each
copy keeps its own component register, which may differ only as 0 in the design's copy against 3 in the
mutant's, at any time. Every other register and every output must be equal in every cycle, and SymbiYosys
proves it by k-induction of depth 3 in about 3 s. The proof was seen to fail where the copies differ. Against
mutant 10, in the same file and caught by the ``wdma`` test, the induction step fails. With the mutant's
value changed by hand to 2 (the base of component 2) and the pair given as 0 and 2, the base case fails on the
base address register. The two scripts only name their module, files, loose register and time limit, and share one
proof runner (``prove.sh``), which removes the flattened copies once the proof has ended.

Mutant 33 swaps the two choices of the first component-line to conceal outside the packet check
(``owe_first_comp_o`` of ``fb_dlane_seq``). A malformed component-line then conceals the next expected
component in place of its own, and the rest of a frame concealed after the decoder is disabled with the link
quiet starts at the last decoded component in place of the next expected one. Both are component 0 in
grayscale. The decoder lane testbench runs its malformed tests in grayscale and never disables the lane, so
``dlane_color_loss`` reaches neither case. ``color_malformed_payload`` catches the mutant: the three payloads
cut short in mid-band are found malformed while the lane decodes them, and with the mutant none of the three
component-lines is written, which the destination check reports. ``color_stop_mid_frame`` catches it too,
when it is named in the row in place of that test. There the owed component-lines after the stop start one
component early, so component 2 of the last line is never written in any lane and DEC_FRAMES stays 0.
``color_packet_cut_extend`` does not catch it, because the receive checks discard a packet that is cut short
or overrun, and the lane finds the gap at its next packet, in the packet check.

Mutant 20 widens the enable of the interruption pixel's x register (``ri_x_q`` of ``fb_ctx``) from an
advancing cycle with a run verdict or a run scan to any cycle that advances or has either. The register is
read only in the advancing cycle that ends the run unit's reconstruction of the interruption pixel, and every
stop of a run, which starts that phase, loads it in both versions. During the phase the run scan is off and the
loop's last stage is empty, so no verdict is seen, and every extra load is overwritten before a use or falls
after it. The context unit test at seeds 1, 2 and 3, with random stalls on both outputs, does not catch it. No
equivalence proof was made, because the induction would need invariants of the loop and the walker that are
not written. The waiver gives the full reason and what was tried.

Coverage
--------

Line and branch coverage of the RTL is measured in Verilator, which runs the same top-level testbench as the
simulator of record. ``make coverage`` runs ``dv/coverage/coverage.py``. It builds the testbench at LANES 8 and
LANES 2 (MAX_BITS 16) with line and user coverage counters, with COLOR 1 and, for ``color0_refuses``, a LANES 8
build with COLOR 0. It runs every quick test of those builds and the unit tests ``errmap``, ``genc``, ``csr``,
``rdma``, ``ctx_s1`` and ``ram``, and merges the data of the runs that pass. ``--jobs N`` limits both the
simulations and the builds that run at once. A failed run counts for nothing. A test listed as a known failure
that ran and failed is reported, and any other failure, or a test or unit bench that could not run, fails the
target.

The counts cover every file of the RTL file list and no testbench or model file. They are summed over all
instances and all builds.

==============  ======================================================================================
Measure         What is counted
==============  ======================================================================================
Line            Every line inside a procedural block, if or case arm, or conditional operator. A line
                is hit when any counter that spans it is non-zero. Continuous assignments without a
                conditional operator and instance connections carry no counter.
Branch          Every arm of an if (the implied else of an if without one included), every case item
                and default, and both arms of every conditional operator. An implied case default is
                not counted.
Cover point     Every cover property of the testbench models and bound checkers in the runs.
Covergroup bin  Every bin of the testbench's covergroups (see `Covergroups`_), read from the coverage
                data because the second simulator's ``get_coverage()`` returns 0.
==============  ======================================================================================

Lines and branches must each reach 90%, and every cover point and covergroup bin must be reached. The closing
line gives both counts. Exclusions are listed in
``dv/coverage/exclusions.txt`` by file and line range, pattern or function name, each with its reason. An
exclusion that matches nothing fails the target. The two constant functions that size the CRC and the
near-lossless range tables are excluded, because they run only at elaboration. The cover property on stalled
read data in the memory model is waived, because the read master never stalls read data and a hit would be a
finding.

===============  ==============  ==============  ===========
Measure          Hit             Total           Coverage
===============  ==============  ==============  ===========
Lines            3,708           3,729           99.4%
Branches         2,164           2,181           99.2%
Cover points     35              36              the other is waived
Covergroup bins  47              47              all
===============  ==============  ==============  ===========

These figures are from the run of ``make coverage`` in ``.ci/run`` on commit 1c20d58, whose RTL is that of
release 1.3. The run lists the lines still missed in ``missed_lines.txt`` of its build folder: 9 in
``fb_dlane_ctl``, 7 in ``fb_rdma_seq``, 2 each in ``fb_rate`` and ``fb_ctx_seq``, and 1 in ``fb_ctxmem``. The run
before color was enabled traced the misses of the same units to the decoder lane's exits on a run or an
interruption error out of range, an encoder start while the read sequencer is busy and a path of its
configuration error, the virtual buffer's saturation at its top, a read of the context store in the cycle of a
reset, and the default arms of state registers. The misses of this run were not traced again.
