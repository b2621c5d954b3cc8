Known issues
============

Features not yet built, targets not yet met and tests that fail are listed here, one line and a reason each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Concealment of lost lines
     - Not built. A decoder lane counts lost lines and resumes at the next band start, but writes nothing for the
       missing lines, so the destination keeps old pixels there and CONCEALED_LINES stays zero. For the same
       reason a decoder disabled in mid-frame leaves the frame's missing lines unwritten. The tests
       ``loopback_drop``, ``loopback_flip``, ``loopback_drop_flip``, ``loss_at_band_end`` and
       ``outage_all_lanes`` fail on this and are listed as known failures.
   * - Rate control
     - Built as *Frogbit-LS interface specification*, section "Rate control and NEAR", describes it. The
       reference model takes each line's NEAR from the packet headers, so rate control is checked by the NEAR
       bound, the lock mask and the packets recoded at the NEAR of their headers, not against an independent
       model of the controller.
   * - Context store comparison at band ends
     - Not built in the top-level testbench. Decoded frames equal to the model across band starts imply that the
       stores agree in effect, and the reference model compares its own encoder and decoder stores in its
       self-test, but the RTL stores are not compared directly.
   * - Compression at RESTART_LINES 16
     - Measured by ``make compression`` on the reference model's packets at NEAR 0: the payload is above 105% of
       the JPEG-LS encoder's scan data on three 8-bit frames, overlay on a ramp (111.3%), horizontal ramp (110.5%)
       and phantom (106.0%). With one band a frame every frame is within target. The context resets every 16 lines
       cost more than the margin on smooth frames.
   * - Full-design timing
     - ``make synth`` misses 80 MHz at the slow corner by 3.50 ns on the synthesis estimate of the layout (2.91 ns
       before the last encoder loop change). Every unit alone meets the clock (``make syn-unit``), the encoder
       loop unit with 0.04 ns and the decoder lane with 0.01 ns to spare. The worst path is the encoder loop in its
       lane: the per-line NEAR register fans out to every residue unit of the loop, and the run-interruption error
       in fb_run reaches its multiply unregistered. Two attempts were made on the encoder loop alone and two on
       the decoder loop; the fix in the full design is not made.
   * - Malformed payload line
     - A payload that passes the CRC but cannot be decoded is specified as a lost line. The decoder lane drops
       the lines after it up to the next band start, but writes the malformed line itself as decoded and does not
       count it as lost. The unit test group ``malformed_strict`` shows this and is not in the test list; the
       default group ``malformed`` excludes that line.
   * - Mutants
     - 27 of the 30 deliberate test bugs are caught by their tests. Mutant 29 (a reset value in the decoder's run
       unit) is shown equivalent by a bounded check from reset that finds the whole state of both copies equal
       from the second cycle on, not by an equivalence tool. Mutant 20 is waived with its reason in
       ``dv/mutants/waivers.txt``. Mutant 11 (the write DMA's read grant) survives since the write DMA was given
       first use of the line buffer's read port: no test makes the line buffer refuse a read. It is listed in
       ``dv/mutants/known_survivors.txt`` and counted as failed.
   * - Test ``frame_number_repeat``
     - Not written. The rule it would cover (a line below the expected one starts a new frame) is covered by the
       receive parser's and the decoder lane's unit tests and by ``encoder_restart``.
   * - Reads past the end of an array
     - ``make elab`` warns that some indexed reads (the 41-row context arrays, per-lane selects at LANES below 8)
       can pass the end of their array. The indexes cannot reach those values by construction, which is argued,
       not proved.
