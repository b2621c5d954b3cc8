Known issues
============

Features not yet built, targets not yet met and tests that fail are listed here, one line and a reason each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Three-component color, what was not run
     - Color is enabled and passes its tests (``make test``, ``make test-perf``). Neither loop was probed at
       10.5 ns by ``make syn-unit`` on the color RTL. ``make formal`` proves the RUNindex of each component in
       the encoder and in the decoder lane, and the encoder's loop with the transform, but not the decoder
       lane's loop, which only simulation checks. The decoder lane's proof assumes its sequencer's and run
       unit's rules, which simulation asserts.
   * - Mutant table
     - 36 rows. Row 21 left the table when the color transform rewrote its line in the context walker, and row
       5 when the credits of frames ahead rewrote its line in the read master. No row was drawn in their place.
   * - Whole-block timing
     - On the RTL of release 1.4 ``make synth`` meets 80 MHz at the slow corner with 0.14 ns to spare at its
       default effort of 3 (run AA of *Frogbit-LS implementation*, section "Full design"), on the decoder loop.
       At effort 2 the same RTL meets by 0.01 ns with the default draw (run Y) and misses by 0.06 ns with
       ``SYNTH_SEED=1`` (run Z), on the decoder loop's path from the code values and their products into Ra,
       which the kept reconstruction cases do not shorten. Synthesis stops shortening paths once the clock is
       met, so no slack of a passing run measures the margin, and runs of one RTL have spread over 0.56 ns by
       the draw alone. The decoder loop keeps no measured margin in the whole block. ``make synth`` at effort 3
       takes about 21 minutes on 8 cores and 18 GB of memory at the peak.
   * - Margin of the loops
     - At a 10.5 ns probe of ``make syn-unit`` the decoder lane meets with 0.12 ns to spare, short of the
       0.3 ns aimed at, with three groups of paths within 0.04 ns of each other, and the encoder lane misses by
       1.05 ns (the loop stage, Ra to the update stage's scaled error) (*Frogbit-LS implementation*, section
       "Margin of the loops"). A change that forms A from the product without the reduced quotient, and the
       scaled error from Ix - med ahead of the context select, brought the encoder lane's probe to 0.78 ns
       short, with the run interruption's quotient as its worst path. It was not adopted, because the block
       met without it on release 1.0. In run R the encoder's context walker is the block's worst path.
       On the RTL of release 1.3 the same probe of fb_dlane met by 0.11 ns, with 0.15 ns on the loop. With the
       reconstruction cases kept (release 1.4) it misses by 0.015 ns, on the run index into the bit fetch's
       ready flag, with 0.012 ns on the loop. In the unit alone the loop is set by the code values and their
       products, so the kept cases gain nothing there. They were kept for the whole block, where synthesis had
       merged the cases (runs V and Y of *Frogbit-LS implementation*, section "Full design").
   * - Compression at RESTART_LINES 16
     - Measured by ``make compression`` at NEAR 0: the payload is above 105% of the JPEG-LS encoder's scan data
       on three 8-bit frames, overlay on a ramp (111.3%), horizontal ramp (110.5%) and phantom (106.0%). With one
       band a frame every frame is within target. Nearly all the extra payload is the band's first line, whose
       row above is a constant. Two changes were tried in the reference model (other initial context values, and
       the first line coded in one dimension); each made other frames larger, so neither was adopted, and these
       figures are the best ones (*Frogbit-LS verification*, section "Cost of bands").
   * - Enable from idle
     - An enable is from idle when STATUS.ENC_BUSY is clear in the cycle of the write. The rule takes it that
       ENC_BUSY never falls for a cycle while a line is still passing between the read master, the lanes and
       the transmit mux. No assertion checks this.
   * - Destination bits above BITS
     - *Frogbit-LS interface specification*, section "Destination memory", writes the bits above BITS as zero
       in every container. The testbench checks them in the 16-bit container only, and leaves them unchecked
       in the packed containers.
   * - Paths between units
     - The constraints take every port of a unit as registered on the other side, with 2.5 ns of the period
       outside the unit. Each unit was synthesized alone with ``syn/fb.sdc`` and every port timed with ideal
       clocks before repair. 23 nets between units have more than 2.5 ns of logic on both sides, and some paths
       pass through a unit. Most lie in the decoder lane: the owed-line requests and counts from fb_dlane to
       fb_dlane_owe, the write master's take of an owed line through fb_linebuf_dec into fb_dlane_owe and back
       to fb_wdma as the lane's leave report, the line buffer's write-back descriptor and valid flag, the read
       request and grant between fb_wdma and fb_linebuf_dec, the line start, lane start and leave reports, and
       the words of the row above. The others are the encoder line buffer's words into fb_ctx, the packer's
       flags into the rate control and the coder, the parser's busy flag into the decoder lane, the register
       block's enable check into the read master, and the busy flags into the APB read data. By those figures
       the two sides add up to as much as 15.7 ns (the take through the line buffer) against the 12.2 ns of the
       period less its uncertainty. Each layout times only its own side, against the port delay, so ``make
       pnr`` cannot fail on these paths. Only ``make synth`` times them whole, on its estimate of the layout,
       where they meet. No timing of the routed units joined together was made.
   * - Clock of the port delays
     - The port delays of a unit, the reset release included, count from the ideal clock edge, so the units'
       clock trees are taken as balanced with each other. No skew between the trees of two units is
       accounted, because the block is never laid out whole.
   * - Concealment of a third run of lost lines
     - A loss that would start a third run of owed lines makes reception wait until the oldest run is
       written. The wait follows the pace at which the memory takes writes, and is bounded in *Frogbit-LS
       interface specification*, section "Receive checks". ``rx_wait_third_run`` holds both receive buffers
       of a lane full while a third run is pending: its receive port waited 50,894 cycles, 7,074 of them not
       held back by the memory, within the bound that ``fb_rx_wait_chk`` asserts. The design review's aim that
       reception never waits on concealment is met only for two runs of owed lines.
   * - Context store check at raw band ends
     - The store check compares no band whose last line is raw, since the encoder's store then holds the raw
       line's updates and both ends discard that state at the reset. Loopback tests in which every band ends on
       a raw line (``checkerboard_raw``, ``loopback_noise_full_s64_b16``, ``loopback_m12_checker_s64_b12``,
       ``loopback_l1_runedge_s32_b8_l1``, ``loopback_l2_runedge_s32_b16_l2`` and the perf tests on noise and
       checkerboard frames) compare nothing and say so in the log. ``near_change`` compares the encoder with the
       decoder only, because the model runs after the simulation there.
   * - Rate control
     - Built as *Frogbit-LS interface specification*, section "Rate control and NEAR", describes it. No model
       predicts the NEAR sequence, which depends on timing. Every decision and the virtual buffer are checked
       against a shadow of the rule in the controller's bound checker, the packet stream against the step,
       ceiling and lock rules, and every rate run is recoded by the model with the NEAR of its headers.
   * - Mutants
     - 33 of the 36 deliberate test bugs are caught by their tests. Mutant 29 (a reset value in the decoder's
       run unit) is proved equivalent by an unbounded induction proof over two whole decoder lanes from reset
       (*Frogbit-LS verification*, section "Mutants"), written for SymbiYosys directly, because the
       equivalence front end eqy compares without a reset and reports the register as different. Mutant 37
       (a value of the component register in the write master's line setup that selects the same base) is
       proved equivalent by the same method. eqy was not run on it. Mutant 20 is waived, because no test can
       observe it and no proof was made. The reason is in ``dv/mutants/waivers.txt``. Mutant 11 is caught by the receive wait bound in
       ``outage_half_frame``, where the write master stops, not by a data check.
   * - Time of the decoder loop part's proof
     - ``make eq-all`` proves every routed unit, the lane units by parts, each part with the stages of its
       own synthesis. The proof of ``fb_dlane_loop`` took 275 to 1,672 s of its budget of 3,600 s in the runs
       made (502 s on the RTL of release 1.4), where it took 92 s while the part was kept in place in a synthesis of the whole unit. Synthesized
       alone, this part misses the clock on the estimate of synthesis by 2.07 ns, on a path from
       ``forward_hit_i`` to ``rx_o`` without a register, which meets once the unit is laid out
       (*Frogbit-LS implementation*, section "Layout").
   * - Sign-off checks of the layouts
     - Only the router's DRC count was checked. The PDK's own DRC and LVS decks were not run on any unit, the
       block is laid out unit by unit and never whole, and no routed netlist was simulated.
   * - Netlist simulation
     - ``make netsim`` runs the reset check and one loopback test on a synthesized netlist of the whole block,
       without the bound checkers and without the comparison of the context stores, which need the RTL's
       hierarchy.
