Design review
=============

The architecture was reviewed before any RTL was written, against the requirements alone, by working concrete
cases through it: operations that meet on the same state, full queues, errors and resets in mid-operation, and
the budgets recomputed. A second review of the plan added cases R1 to R4, and the review of the three-component
color extension added cases DR11 to DR15. Each finding is listed with the fix that the architecture took and the
test or run that covers it. Tests are named as ``make test`` runs them (see *Frogbit-LS verification*).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - White text on black at NEAR 0: an error of +255 is reduced to -1 for coding, but the context was updated
       with +255, so the decoder's k differs on the next hit and the decode is wrong.
     - high
     - Modulo reduction sits in the loop unit before the context update and the forwarding compares, as a
       shared leaf. The Golomb encoder takes the reduced error.
     - ``overlay_near0``, ``overlay_near3``, unit test ``ctx_s1``, which fails unless a modulo reduction
       changed an error
   * - DR2
     - One valid bit per row of 9 contexts: after a reset the first write validates the row and its other 8
       contexts read stale values, which differ between the ends after a raw line. Lazy initialisation also took
       initial A from whichever NEAR first touched the row.
     - high
     - One valid bit per context, initial A from the NEAR of the line after the reset, updates in flight
       dropped at a reset.
     - ``raw_then_coded``, ``near_change``, unit test ``ctx_s1`` (raw lines, NEAR changing every line, a reset
       in mid-line), formal proof ``ctxmem`` (clears included)
   * - DR3
     - A band that ends on a raw line: the encoder's store holds that line's updates and the decoder's does not,
       so the stores differ at the restart.
     - medium
     - The reset caused by a raw line takes effect at the end of that line on both ends.
     - ``checkerboard_raw`` and ``raw_then_coded``, decoded against the model across band starts, and the context
       store check at every band end of every loopback test (``ctx_match_*``). A band whose last line is raw is
       not compared, since both ends discard that state at the reset (known issues)
   * - DR4
     - 16-bit noise with every lane raw and memory latency 100: waiting for a whole slot and rebuilding the raw
       payload after the line puts the last beat near cycle 1,300 against 1,234.
     - high
     - Lanes start on their first landed source words, each packet half builds the raw payload while the line is
       coded, and the plan carries a step-by-step latency budget.
     - ``latency_noise16`` and ``latency_checker12`` (encoder latency at the 617-cycle line pace, both met)
   * - DR5
     - The decoder loop also feeds back the bit position, so the shift, zero count, extraction and unmapping sit
       in the loop.
     - medium
     - The loop is stated with both registers, lengths and windows are formed per candidate and selected late.
     - ``make syn-unit UNIT=fb_dlane`` and ``UNIT=fb_dec_lane`` (met alone by 0.02 and 0.03 ns, and the decoder
       lane by 0.12 ns at a 10.5 ns probe), ``make pnr UNIT=fb_dlane`` (laid out, met at both corners),
       ``make synth`` (the whole block meets by 0.03 ns, with the decoder loop as its latest path)
   * - DR6
     - Reset in mid-traffic with 5 of 16 write beats sent: the interconnect still waits for 11 beats and the next
       burst completes the old one, and read data in flight is taken for new requests.
     - high
     - The block's reset is also the reset of the AXI and stream peers, and clearing an enable stops at a frame
       boundary after the outstanding transfers, with an idle status.
     - ``reset_mid_encode``, ``reset_mid_decode``
   * - DR7
     - A ``lines_ready`` pulse in the first cycle after reset is lost, so line n is fetched on pulse n+1 for ever.
     - high
     - ``frame_start`` marks line 0, pulses are discarded until a frame start, and an early frame start is
       counted and the old frame finished with its missing lines taken as ready.
     - ``pulse_lost_in_reset``, ``missing_pulse``, ``early_frame_start``
   * - DR8
     - The encoder restarts at frame 0 while the decoder expects frame 1, and the whole frame is dropped as old.
     - medium
     - Any intact packet whose frame number differs from the lane's current frame starts a new frame.
     - ``encoder_restart``
   * - DR9
     - Flat 8-bit fill: every stripe-line ends its own run and every restart resets RUNindex, so the payload is
       many times that of a JPEG-LS encoder, and a fill of 128 under a zero row above codes every band start in
       regular mode.
     - high
     - A run that reaches the end of a stripe-line is not coded, the decoder extends a run to the line end when
       the payload is exhausted, and the row above a band's first line is that line's first pixel, carried in
       the header.
     - ``compression`` (per frame at RESTART_LINES 16 and 0), ``run_to_edge_smooth`` and
       ``encode_flat_zero_s64_b8``, whose runs to the line end the covergroup bins ``run_to_edge`` and
       ``whole_line_run`` count
   * - DR10
     - A link outage of 130 lines on every lane: each lane writes 130 concealed lines before taking the next
       packet, so the receive port stalls for tens of line periods.
     - medium
     - Reception never waits on concealment. A lane out of step releases packets as they arrive, keeps a copy of
       its last good line and writes the lines it owes from it in the background, while it decodes again from
       the band start that revealed the loss.
     - ``outage_half_frame`` and ``outage_half_frame_c16`` (the receive port never holds a beat back, every
       owed line is written within a third of a frame, decoded lines keep their latency), ``outage_all_lanes``, ``loss_three_runs``, and
       ``rx_wait_third_run`` for the one case in which reception waits, a third run of owed lines, within the
       bound that ``fb_rx_wait_chk`` asserts
   * - DR11
     - Transform on, RESTART_LINES 16, component 0 of line 10 lost. The decoder's component-0 row 15 is a
       concealed copy, and component 1 of line 16, a band start, took g on the line above from it, while the
       encoder used its true row 15. The band after the loss decodes wrong, and at frame line 0 there is no row
       above at all.
     - high
     - On a band's first line g on the line above is component 0's header constant, so
       Rb' = Rc' = Rd' = c(k) - c(0), and a band reads no row of an earlier band in any component.
     - ``color_loss_c0_band_end`` (the next band decoded exactly against the model), and frame line 0 of every
       ``color_loopback_*`` test
   * - DR12
     - B = 16 noise under the transform. Component 0 crosses SW x B only on the escape code of its last
       sample, component 1 starts a cycle later with contexts not yet reset by the raw component-line, and the
       decoder, which resets before component 1, misparses the rest of the band.
     - high
     - A component-line is coded only when the previous one's payload count is final and the reset of a raw
       component-line has been applied. The line may already claim its packet half and read source words, but
       its line symbol and its first context read wait. The architecture estimated the wait at about 10 cycles
       a component-line, 1,758 cycles a line within 1,851.
     - ``color_raw_last_code`` (components 1 and 2 bit-exact against the model), ``color_checker_raw``,
       ``perf_color_*``
   * - DR13
     - Component 2 of a band's last line lost. The loss is seen only at component 0 of the next band, and a
       rule that resumed at the first band start after the concealment writes released that packet undecoded,
       so one loss cost two bands.
     - medium
     - The lane decodes the band-start packet that reveals the loss at once and writes the owed component-lines
       in the background, as for grayscale lines (R2).
     - ``color_loss_c2_band_end`` (the next band decoded, the concealed count equal to the model's)
   * - DR14
     - At x = 0 the transform needed g(-1), a sample of the neighbouring stripe, and Rc' needed component 0's
       row two lines above. At x = SW - 1, Rd' needed g above at SW. The RTL and the model would each guess.
     - medium
     - Differences are formed only inside the stripe, and the grayscale edge rules are applied to the
       differences: Ra'(0) = Rb'(0), Rc'(0) = Rb'(0) and Rd'(SW - 1) = Rb'(SW - 1). The first form of this fix
       took Rc'(0) from the previous line's Rb'(0), which needs a register of the previous line in every lane.
       The grayscale rule needs none.
     - ``color_edges_l1``, ``color_edges_l8`` (bit-exact against the model), ``color_run_edge_c2``
   * - DR15
     - Raising the format version for every packet made a decoder of the first release reject or misread the
       grayscale packets of this release.
     - medium
     - Grayscale packets keep the first format and VERSION 1 bit for bit. Only color packets carry VERSION 2,
       the component index and the mode.
     - The grayscale suite unchanged, every ``loopback_*`` test bit-exact against the model's first-format
       packets, and ``color0_refuses`` (a color packet sent to a build with COLOR 0 is discarded and counted in
       HDR_ERRORS)
   * - R1
     - An outage of exactly 256 frames resumes at a frame with the same 8-bit number, and a line below the
       expected one was dropped as old, so the lanes decode new lines with old contexts and show no error.
     - high
     - The frame number is 16 bits, and a line below the expected one starts a new frame.
     - ``frame_number_repeat``, ``encoder_restart``, unit tests ``rxparse`` and ``dlane``
   * - R2
     - A packet lost at the end of a band is found only at the next band start, which was then released while the
       owed line was written, so one loss cost two bands.
     - medium
     - Decoding resumes at the band start that reveals the loss, and owed lines are written in the background.
     - ``loss_at_band_end``, ``loss_write_backpressure``
   * - R3
     - A side cannot reach idle once its source or link has gone quiet in mid-frame, because the missing lines
       wait for a next frame start that never comes.
     - medium
     - With the enable cleared, the encoder takes the remaining lines as ready after 65,536 cycles without a
       pulse, and the decoder conceals the rest of each lane's frame.
     - ``stop_quiet_source``, ``stop_quiet_link``, ``stop_quiet_link_l2``, ``stop_and_restart``
   * - R4
     - An early frame start left the encoder behind by most of a frame, and a second one made it fetch lines of
       a frame that had already been overwritten.
     - high
     - The old frame is finished, pulses are discarded until its last line has been fetched, and the encoder
       starts again at the next frame start.
     - ``early_frame_start``
