Frogbit-LS implementation
=========================

The block is synthesized for IHP SG13G2 at the slow corner (1.08 V, 125 C) against the timing constraints in
``syn/fb.sdc`` (see `Constraints`_). Standard cells come from the kit's slow-corner library. The SRAM macros
are read from their own slow-corner Liberty files and stay black boxes, and their simulation models in
``dv/models`` are never read by synthesis. The technology and cell LEF files give the wire estimate.

The synthesis figures below come from the two make targets of the table unless their section names another, and
those of layout, equivalence and netlist simulation from ``make pnr``, ``make eq`` or ``make eq-all`` and ``make
netsim``. The tools that run them, and their versions, are listed in ``tools/README.rst``.

=============================  ===========================================  ==================================
Target                         Design                                       Results
=============================  ===========================================  ==================================
``make synth``                 ``fb_top`` from ``rtl/fb_rtl.f`` at its      ``build/synth``: netlist, log,
                               default parameters (LANES 8, MAX_BITS 16)    ``summary.txt``, ``paths.txt``
``make syn-unit UNIT=name``    one module and everything below it, with     ``build/syn/name``: netlist, log
                               the same constraints and libraries
=============================  ===========================================  ==================================

``make synth`` fails when the clock is missed, so it passes only once the whole design meets timing.

Constraints
-----------

One file, ``syn/fb.sdc``, constrains every run: the whole block (``make synth``) and each unit alone
(``make syn-unit``, ``make pnr``). A unit's ports stand for the wires to its neighbours inside the block, and
are constrained as such.

=========================  ===================================  ==============================================
Ports                      Constraint                           Reason
=========================  ===================================  ==============================================
``clk_i``                  clock of 12.5 ns (80 MHz), 0.3 ns    the block's one clock
                           of uncertainty
inputs and outputs but     maximum delay 2.5 ns, minimum        the peers are registered, a fifth of the
``clk_i`` and ``rst_ni``   0.5 ns, outside the port             period outside on each side
inputs but ``clk_i``       driven by ``sg13g2_buf_4``,          a mid-size buffer at the far end of 400 um of
                           load 0.069 pF                        wire
outputs                    load 0.073 pF                        400 um of wire and the input of
                                                                ``sg13g2_buf_4`` (4 fF)
``rst_ni`` of a unit       input delay: maximum 5.5 ns,         the release of ``fb_rst_sync``, timed for
                           minimum 0.25 ns                      recovery and removal
``rst_ni`` of ``fb_top``   false path                           asynchronous, enters ``fb_rst_sync`` alone
=========================  ===================================  ==============================================

A unit's neighbour may lie across the die, and the wiring between units is buffered, so each port sees a
mid-size buffer at the other end of a wire of a few hundred micrometres. The wire is taken as 400 um at the
platform's wire estimate of 0.173 fF a micrometre (69 fF). An input adds that wire to its own load and an
output drives it and the buffer's input.

Inside the block a unit's ``rst_ni`` is the output of ``fb_rst_sync``, which asserts the reset at once and
releases it on a clock edge. The release must meet recovery and removal at every register of the unit, so a
unit run times ``rst_ni`` as a synchronous input. Its maximum delay holds the synchronizer's clock-to-output
at the slow corner (0.4 ns) and a buffered wire from the middle of the die to a corner, about 11 mm for the
block's 66 mm\ :sup:`2` of cells and macros at about half utilization, at 0.45 ns a millimetre (a
``sg13g2_buf_8`` every millimetre). The minimum is the clock-to-output at the fast corner (0.15 ns) and one
buffer. The block's own ``rst_ni`` reaches only the synchronizer's asynchronous reset pins and is the one
false path. The file tells the two cases apart by the synchronizer's instance ``u_rst_sync``, which only
``fb_top`` holds. In ``make synth`` every path from the synchronizer to the registers is timed. No multicycle
path is declared.

Synthesis only warns on a line of the constraints that it cannot apply. Every target that synthesizes reads
its logs for that warning and fails on one, and ``make elab`` reads the file against ``fb_top`` at both of
its builds and against every unit of the layout, without synthesis, and fails the same way.

Synthesis times recovery at the slow corner, beside setup, and times no hold or removal. ``make synth`` and
``make syn-unit`` print the worst recovery path into an asynchronous reset pin, with ideal clocks and before
repair, and ``make synth`` writes it to ``summary.txt``. They fail when the log holds no such path. ``make
pnr`` reports recovery and removal at both corners (see `Layout`_).

Timing figures
--------------

The slack quoted here is the one that synthesis finds on its estimate of the layout, which counts wires from
the placement density, a clock tree and buffers at the ports. The log also gives a second timing with ideal
clocks and wires by fan-out alone, before any buffering or sizing. That second figure is listed for the full
design only, because no repair step has run on it.

Synthesis stops shortening a path once it meets the clock and spends what is left on area, so a slack of a
few picoseconds in a unit that meets is expected. It does not by itself mark a long path. When one path
misses the clock by more than about 15%, synthesis stops working on the paths that are already out of reach
and the whole netlist is built slower, so the other slacks of such a run are no longer a measure of their own
logic.

That judgement is made once for the whole build, and a large build is judged and built less tightly than one
unit alone, so a unit that meets with a few hundredths of a nanosecond alone can miss inside the block (see
`Whole block against one lane`_). A unit run also gives its ports the 2.5 ns of the block's own ports. Inside
the block a path that leaves one unit and enters another has a single period for both parts, which no unit
run checks.

Full design
-----------

``make synth`` reads the whole design at its default parameters in one run. Runs A to H in the table were built
flat, as one module, which is the default of ``make synth``. Each column names the commit of this repository whose
RTL was read. Every run of this section but runs Q to S was made with an earlier form of ``syn/fb.sdc``, whose
ports had no load or driving cell. The block's ``rst_ni`` was a false path then as now.

* Run A, commit bcc2eec: the design before the timing work described here.
* Run B, RTL of commit c8f648d: the read DMA with its registered sideband, the split packer, and the first
  constant copies of the encoder's and the decoder's loops merged in.
* Run C, commit ff81449: run B plus the later loop changes of both lanes (the encoder loop's offset formed from
  prepared residues, the decoder's window picked after the shifts) and the packer's coded room.
* Run D, commit 85e3678: run C plus the decoder's concealment (a line buffer of four slots a lane, the write
  master's two-word read), its line sequencer, and the decoder's short window moves.
* Run E, commit 6d62991: run D plus the encoder loop that picks its reconstruction among values formed for
  every candidate context, with the residues formed in a stage in front of the walker, and the split line
  buffer.
* Run F, commit 50a7b45: run E plus the decoder loop that forms its code values and their products once a k,
  reconstructs every case of the median before Ra selects it, and registers the returned payload beat before
  the bit fetch places it.
* Run G, commit 9631a2b: run F plus the late take select of the concealment writer, the split of the
  decoder's line control, the run interruption's quotient formed from products registered a cycle ahead,
  and MAXVAL copies that keep only the bits from 8 upward.
* Run H, commit 138a014: run G plus the decoder loop that registers the escape test beside each zero count of
  the bit fetch, the one-hot k slots of the forwarding and the k store, and Rb and Rb - Rc less MAXVAL + 1 in
  the read stage, and the decoder frame start on a change of geometry. Its RTL is that of release 1.0.

=====================================  =========  =========  =========  =========  =========  =========  =========  =========
Figure                                 Run A      Run B      Run C      Run D      Run E      Run F      Run G      Run H
=====================================  =========  =========  =========  =========  =========  =========  =========  =========
Cells                                  2,287,302  2,437,803  2,447,694  2,486,981  2,596,759  2,987,469  2,984,745  2,974,579
Registers                              385,546    394,443    394,880    398,034    409,524    411,211    411,283    412,897
Area, cells and macros (mm\ :sup:`2`)  52.17      53.91      53.93      57.47      59.05      62.62      62.85      62.48
Slack, estimate of the layout (ns)     -3.83      -4.75      -4.15      -3.54      -1.68      -0.13      -0.68      0.03
Worst slack, ideal clocks, unrepaired  -8.38      -9.87      -9.66      -8.77      -5.86      -4.05      -4.57      -3.56
Processor time (minutes)               16         18         22         25         15         21         24         34
Wall time (minutes)                    15         36         32         16         9          13         12         12
Peak memory (GB)                       7.3        7.9        8.2        9.0        8.4        9.1        9.3        9.3
=====================================  =========  =========  =========  =========  =========  =========  =========  =========

Runs A to C use 128 x 2P_256x32 (12.32 mm\ :sup:`2`) and 64 x 2P_64x32 (3.37 mm\ :sup:`2`) SRAM macros. Runs
D to H use 160 x 2P_256x32 (15.40 mm\ :sup:`2`), because every decoder lane's line buffer holds four
reconstructed slots, and the same 64 x 2P_64x32. The wall times were taken while the machine was shared with
other jobs, so only the processor time compares between runs.

Run H, on the RTL of release 1.0, meets the clock with 0.03 ns to spare on the estimate of the layout, and
synthesis reports the clock in reach, with none of the period left unused. Runs A to G missed it, by 0.68 ns in run
G. Synthesis stops shortening paths once the clock is met (see `Timing figures`_), so the slack of a run that meets
says little about the margin left. The margin of the loops is measured at a shorter period instead (see `Margin of
the loops`_). Runs of the same or nearly the same RTL differ, because synthesis chooses its structures afresh each
time (see runs L, M and N below), and no second run of the RTL of release 1.0 was made. The worst paths of runs E
to H are listed under `Worst paths`_.

Runs I to P read RTL with three-component color built in every unit (COLOR 1, the default), again built
flat at LANES 8 and MAX_BITS 16.

* Run I, commit 0c7672c: the first RTL with color in every unit, whose encoder still refuses the color modes
  at a frame start.
* Run J, commit 15888fb: the color modes enabled in the registers. Its decoder RTL is that of run I, and the
  changes since run I lie in the register block and the encoder's context and run units.
* Run K, commit 07a976b: run J with the decoder loop's Ra cases formed by adding Ra to a sum of the other
  operands, which is formed before Ra arrives (``fb_dlane_rec``). No other RTL changed.
* Run L, commit 314c391: run J with a fix of the read DMA's sequencer (``fb_rdma_seq``), which counts a frame
  start after a re-enable and in its setup cycles. The change of run K is reverted, so the decoder RTL is
  again that of runs I and J.
* Runs M and N, commit 314c391: the RTL of run L, synthesized with other seeds (``make synth SYNTH_SEED=1`` and
  ``SYNTH_SEED=2``), which draw the netlist anew from the same RTL and constraints.

=====================================  =========  =========  =========  =========  =========  =========
Figure                                 Run I      Run J      Run K      Run L      Run M      Run N
=====================================  =========  =========  =========  =========  =========  =========
Cells                                  3,550,120  3,545,403  3,560,736  3,555,813  3,561,397  3,552,986
Registers                              477,914    477,914    477,914    477,915    477,915    477,915
Area, cells and macros (mm\ :sup:`2`)  98.18      98.11      98.53      98.15      98.28      98.46
Slack, estimate of the layout (ns)     0.02       -0.16      -1.34      -0.003     -0.02      -0.56
Worst slack, ideal clocks, unrepaired  -4.00      -4.56      -5.88      -4.23      -4.96      -5.45
Processor time (minutes)               37         38         36         40         41         39
Wall time (minutes)                    35         31         23         13         15         17
Peak memory (GB)                       10.8       10.8       11.3       11.2       10.9       11.1
=====================================  =========  =========  =========  =========  =========  =========

All six runs use 448 x 2P_256x32 (43.13 mm\ :sup:`2`) and 64 x 2P_64x32 (3.37 mm\ :sup:`2`) SRAM macros, for
the rows of three components in the line buffers of both lanes. In run I the latest path is again the
decoder loop, of lane 7, from the registered escape field (``u_loop.u_code.escape_raw_q``) to the
reconstructed pixel (``u_ctl.wr_pixel_q``), with 0.02 ns to spare.

Run J misses the clock by 0.16 ns on the estimate of the layout, so ``make synth`` fails on the RTL of commit
15888fb. The latest path is the decoder loop of lane 1, from Ra (``g_dec[1].u_dec_lane.u_dlane.u_ctl.ra_q``)
through 79 cells back into Ra (-0.16 ns) and into the reconstructed pixel (``u_ctl.wr_pixel_q``, -0.16 ns).
Every other group of the run's list meets, the next being the receive port into the parser's copy of the
last header (``rx_tdata_i`` to ``u_rxparse.last_mode_q``, 0.42 ns) and the APB read data (0.62 ns). With ideal
clocks and before repair the worst endpoint is the decoder's run interruption error
(``g_dec[2].u_dec_lane.u_dlane.u_rint.u_ri.errval_q``, -4.56 ns). Synthesis rates the miss at 1.3% of the
period, within the spread between its estimate and a layout. The decoder loop is the same RTL that met by
0.02 ns in run I, so the miss is the build of the whole block choosing other structures, as between runs of
nearly the same RTL above, and shows that the loop has no margin in the whole block. Neither loop was probed
at 10.5 ns on the color RTL, and no run at a higher effort of synthesis was made.

Run K misses the clock by 1.34 ns, on the same loop of lane 0, from Ra (``u_ctl.ra_q``) through 84 cells back
into Ra and into the reconstructed pixel (-1.33 ns). Every other group meets, the receive port into a lane's
packet descriptor (``u_rxparse.g_lane[2].u_lane.desc0_q``) by 0.26 ns and the APB read data by 1.32 ns. With
ideal clocks and before repair the worst endpoint is the bit fetch's tail
(``g_dec[1].u_dec_lane.u_dlane.u_fetch.tail_o``, -5.88 ns). Synthesis rates this miss at 10.7% of the period.
The change of run K did not shorten the loop in the whole block, and it was reverted.

Run L, on the RTL of the color release candidate, misses the clock by 0.003 ns on the estimate of the layout,
so ``make synth`` fails on it. The latest path is again the decoder loop, of lane 6, from a valid flag of the k
store's override (``g_dec[6].u_dec_lane.u_dlane.u_fwd.u_kmem.override_valid_q``) through 61 cells into Ra
(``u_ctl.ra_q``). It is the only path that misses: the next ones, from the override into the reconstructed
pixel (0.05 ns) and from the forwarded bias flags (``u_fwd.pend_below_q``) into the reconstructed pixel and Ra
(0.10 ns), meet, and so do the receive port into the parser's error flag (``u_rxparse.bad_q``, 0.76 ns), the
APB address into the read DMA's sequencer (``u_rdma.u_seq.received_q``, 0.79 ns) and the APB read data (1.28
ns). With ideal clocks and before repair the worst endpoint is the encoder's run interruption store
(``g_enc[5].u_enc_lane.u_ctx.u_ctxmem.ri_a_q``, -4.23 ns). The decoder RTL of run L is that of runs I and J,
which met by 0.02 ns and missed by 0.16 ns. The slack of the same decoder loop thus moves by 0.18 ns with
changes elsewhere in the block, and the loop has no margin in the whole block. The wall times of runs K and L
were taken on a less loaded machine than those of runs I and J.

Run M misses the clock by 0.02 ns. Its latest path is the decoder loop of lane 1, from the registered escape
field (``u_loop.u_code.escape_raw_q``) to the reconstructed pixel (``u_ctl.wr_pixel_q``), the path that met by
0.02 ns in run I. With ideal clocks and before repair its worst slack is -4.96 ns. Run N misses by 0.56 ns,
on the decoder loop of lane 7 from the forwarding's copy of the last written context
(``u_fwd.written_ctx_q``) into Ra. Runs L, M and N of the same RTL thus spread over 0.56 ns by the draw alone.
No run at a higher effort of synthesis was made: the tool estimates it at five times the run time, for a gain
of about 2.5%.

Runs O and P shorten the decoder loop's paths that started at registers feeding its late selects.

* Run O, commit 4a8a2b6: run L with the k store's view (``fb_dlane_kmem``) chosen by select registers set
  one-hot a cycle ahead, one for each of the write of the next cycle, a later write to the row in view, the
  array and the initial entry, in place of a priority chain of three registered flags. Two copies of the old
  and the new store were proved equal in every output from reset by k-induction before the run.
* Run P, commit 32a6db3: run O with the escape value of the decoder's code unit (``fb_dlane_code``) registered
  already incremented, which takes a 16-bit increment out of the loop, and with the read DMA's numbering of
  the frame after a re-enable (``fb_rdma_seq``).

=====================================  =========  =========
Figure                                 Run O      Run P
=====================================  =========  =========
Cells                                  3,541,649  3,550,567
Registers                              478,131    478,139
Area, cells and macros (mm\ :sup:`2`)  98.35      98.45
Slack, estimate of the layout (ns)     -0.44      0.07
Worst slack, ideal clocks, unrepaired  -4.87      -5.19
Processor time (minutes)               38         37
Wall time (minutes)                    14         31
Peak memory (GB)                       11.4       11.1
=====================================  =========  =========

Run O misses the clock by 0.44 ns. The path from the k store's override flag is no longer among the latest, and
the latest path is the decoder loop of lane 5 from the registered escape field (``u_loop.u_code.escape_raw_q``)
into the reconstructed pixel and Ra, through the escape value's increment. Ra into the reconstructed pixel
misses by 0.21 ns in the same run.

Run P meets the clock with 0.07 ns to spare on the estimate of the layout, so ``make synth`` passes on the RTL of
commit 32a6db3. The latest paths are the decoder loop of lane 5 from the bit fetch's zero count
(``u_fetch.zeros_o``) into Ra and the reconstructed pixel (0.07 ns), and the loop of lane 4 from Ra into Ra (0.08
ns). The first path outside the decoder loop is the APB address into the read DMA's sequencer
(``u_rdma.u_seq.issued_q``, 0.71 ns), then the APB read data (0.98 ns). With ideal clocks and before repair the
worst endpoint is a line buffer macro's address (-5.19 ns), which the repair buffers. The run took 31 minutes of
wall time beside a run of the whole test suite. Its 0.07 ns is well inside the spread of runs L, M and N of one RTL
by the draw alone, so the decoder loop still has no margin in the whole block.

Runs Q to S read the RTL of commit 98d7482, which tags the decoder's frames and keeps four destination copies,
credits frames that the source sends ahead of the encoder, widens the count of lost lines and reads the write
master's next line early, with the constraints of `Constraints`_. No RTL of either loop changed after run P.

* Run Q: the default draw, at effort 2, which was then the default effort.
* Run R: run Q at effort 3 of synthesis (``make synth SYNTH_EFFORT=3``).
* Run S: run Q with another draw (``make synth SYNTH_SEED=1``).

=====================================  =========  =========  =========
Figure                                 Run Q      Run R      Run S
=====================================  =========  =========  =========
Cells                                  3,545,417  3,468,087  3,548,414
Registers                              476,439    476,439    476,439
Area, cells and macros (mm\ :sup:`2`)  98.37      97.37      98.38
Slack, estimate of the layout (ns)     -0.07      -0.01      0.01
Worst slack, ideal clocks, unrepaired  -5.30      -3.89      -5.55
Processor time (minutes)               18         59         14
Wall time (minutes)                    5          21         4
Peak memory (GB)                       11.2       16.8       11.1
=====================================  =========  =========  =========

Run Q misses the clock by 0.07 ns, on the decoder loop of lane 7 from the forwarding's hit flags
(``u_fwd.hit_q``) into Ra. Run R meets the decoder loop, and misses by 0.01 ns on the encoder's context walker
of lane 6 (``u_walk.word_q`` into ``u_walk.window_src_q``). Run S meets the clock with 0.008 ns to spare, so
``make synth SYNTH_SEED=1`` passes on the RTL of commit 98d7482. Its latest paths are the decoder loop of lane 2
from Ra into the reconstructed pixel (0.008 ns) and of lane 1 from the forwarding's last written context into
Ra (0.027 ns), and the encoder loop of lane 4 (0.033 ns). The first path outside the loops is the receive port
into the parser's error flag (``u_rxparse.bad_q``, 0.47 ns). In every run the worst recovery check with ideal
clocks is 8.83 ns, from the synchronizer to a register of the read DMA, over 476,439 asynchronous reset pins.
The three runs spread over 0.08 ns, inside the spread of runs L, M and N, so neither loop has margin in the
whole block.

Runs T and U read the RTL of release 1.2 (commit d9e122c), which adds to that of run Q the write master's read
of the next line without a cycle between lines, the decoder line buffer's row above read in pairs of words, and
the decoder frame start after a stop taken from the lanes' stops. No RTL of either loop changed after run P.

* Run T: the default draw, at effort 2, which was then the default effort.
* Run U: run T with another draw (``make synth SYNTH_SEED=1``).

=====================================  =========  =========
Figure                                 Run T      Run U
=====================================  =========  =========
Cells                                  3,553,819  3,552,541
Registers                              477,485    477,485
Area, cells and macros (mm\ :sup:`2`)  98.33      98.32
Slack, estimate of the layout (ns)     0.003      -0.04
Worst slack, ideal clocks, unrepaired  -3.78      -4.30
Processor time (minutes)               18         21
Wall time (minutes)                    13         7
Peak memory (GB)                       11.0       11.3
=====================================  =========  =========

Run T meets the clock with 0.003 ns to spare, so ``make synth`` passes on the RTL of release 1.2. Its latest path
is the decoder loop of lane 2 from Ra into the reconstructed pixel (``u_ctl.ra_q`` to ``u_ctl.wr_pixel_q``). Run U
misses by 0.04 ns on the decoder loop of lane 2, from the NEAR of the code stage into the same pixel. Both ran
beside a run of the test suite, which is why their wall times differ. The worst recovery check with ideal clocks
is 8.83 ns, as in runs Q to S, over 477,485 asynchronous reset pins.

Runs V and W read the RTL of release 1.3 (commit 8c1a90d), which differs from that of run T in the write master
alone, where counts of last lines in flight replace the epoch bit of each decoder frame tag.

* Run V: the default draw, at effort 2, which was then the default effort.
* Run W: run V with another draw (``make synth SYNTH_SEED=1``).

=====================================  =========  =========
Figure                                 Run V      Run W
=====================================  =========  =========
Cells                                  3,554,178  3,565,279
Registers                              477,502    477,502
Area, cells and macros (mm\ :sup:`2`)  98.24      98.36
Slack, estimate of the layout (ns)     -0.05      0.27
Worst slack, ideal clocks, unrepaired  -4.37      -3.94
Processor time (minutes)               16         15
Wall time (minutes)                    4          4
Peak memory (GB)                       11.6       10.9
=====================================  =========  =========

Run V misses the clock by 0.05 ns on the decoder loop of lane 7 from Ra into the reconstructed pixel
(``u_ctl.ra_q`` to ``u_ctl.wr_pixel_q``), the path on which run T met by 0.003 ns, so ``make synth`` fails on the
RTL of release 1.3 with the default draw. Run W meets with 0.27 ns to spare, so ``make synth SYNTH_SEED=1``
passes. Its latest path is the decoder loop of lane 5 from the bit fetch's tail (``u_fetch.tail_o``) into Ra. The
write master's change is outside both loops, so the spread of runs T to W is that of the draw. The worst recovery
check with ideal clocks is 8.83 ns, over 477,502 asynchronous reset pins. Both ran on a machine with 8 cores and no
other heavy job.

Runs X to AA were made on a machine with 8 cores and 24 GB. A repeat of run V there gave the same netlist and
the same miss of 0.05 ns. In run V the latest path was traced cell by cell through the netlist. Its first 1.7 ns
are the compare of Ra with Rc, and the next 2 ns combine it with Rb - Rc and the compare with Rb into the case
of the median and fan it out. That case then picks the operands of a single set of the prediction's sums, their
clamp and the totals of the reconstruction. Synthesis had merged the three cases of the median that
``fb_dlane_rec`` forms side by side, so the compares of Ra ran ahead of the arithmetic in place of picking
among finished results. The reconstruction of each case is now a kept net (``case_rx``), so every case is
built and Ra's compares only pick, for about 12,000 more cells a decoder lane.

* Run X: the RTL of release 1.3 (commit 78945dc) at effort 3 (``make synth SYNTH_EFFORT=3``).
* Run Y: the RTL of commit 363f8e1, whose reconstruction cases are kept, at effort 2 and the default draw.
* Run Z: run Y with another draw (``SYNTH_SEED=1``).
* Run AA: run Y at effort 3, which is the default of ``make synth`` from commit d1b52a1 on. Its RTL is that
  of release 1.4.

=====================================  =========  =========  =========  =========
Figure                                 Run X      Run Y      Run Z      Run AA
=====================================  =========  =========  =========  =========
Cells                                  3,455,672  3,652,986  3,652,504  3,656,747
Registers                              477,502    477,502    477,502    477,502
Area, cells and macros (mm\ :sup:`2`)  97.44      99.48      99.23      99.44
Slack, estimate of the layout (ns)     0.04       0.01       -0.06      0.14
Worst slack, ideal clocks, unrepaired  -4.04      -4.64      -4.85      -4.05
Processor time (minutes)               98         29         29         106
Wall time (minutes)                    21         8          9          21
Peak memory (GB)                       19.0       11.1       11.4       18.2
=====================================  =========  =========  =========  =========

Run X meets with 0.04 ns to spare. Its latest paths lie in the encoder's context walker of lanes 0 and 3
(``u_loop.l_x_q`` into ``u_walk.window_above_q``, 0.038 ns) and context store read (0.040 ns), and in the
decoder loop of lane 7 from Ra into the reconstructed pixel (0.039 ns). Run Y meets with 0.01 ns to spare on
the decoder loop of lane 1, from the bit fetch's escape flag (``u_fetch.escape_o``) into the reconstructed
pixel. Run Z misses by 0.06 ns on the decoder loop of lane 7, from the NEAR of the code stage
(``u_loop.u_code.near_q``) into Ra, a path through the code values and their products that the kept cases do
not shorten. Run AA meets with 0.14 ns to spare, so ``make synth`` passes on the RTL of release 1.4. Its latest
paths are the decoder loop of lane 6 from the bit fetch's zero count (``u_fetch.zeros_o``) into Ra (0.14 ns) and
from the k store's override (``u_fwd.u_kmem.override_view_q``) into Ra (0.19 ns). The first path outside the
decoder loop is the receive port into a lane's packet descriptor (``u_rxparse.g_lane[1].u_lane.desc0_q``,
0.80 ns), and no path of the encoder loop is among the four latest. Effort 3 also builds at effort 2 and keeps
the better netlist, so for one RTL it gives at least the slack of effort 2 on the same draw. Run AA was made with
``SYNTH_EFFORT=3`` on a commit whose RTL, constraints and synthesis script are those of commit d1b52a1, and its
netlist is the one that ``make pnr`` took for its netlist simulation (see `Layout`_).
The worst recovery check with ideal clocks is 8.83 ns in every run.

``make synth SYNTH_MODE=kept`` builds the block as it is laid out. The units that the layout builds
(``fb_csr``, ``fb_rdma``, ``fb_rate``, ``fb_txmux``, ``fb_rxparse``, ``fb_wdma``, ``fb_linebuf``, ``fb_genc``,
``fb_pack``, ``fb_ctx`` and ``fb_dlane``) stay modules of their own. Nothing is moved across their borders,
and each unit is built once for each set of parameters it has in the block. The whole of ``fb_top`` is read
and timed across the units with the constraints of the flat build. The kept build times the paths between
units on the units as they are built, which no unit run checks, and it takes about 7 minutes and 6.7 GB,
where runs F and G took 13 and 12 minutes and 9.1 and 9.3 GB. The netlist is written as one module with the
same instance names as a flat build.

The flat build stays the default of ``make synth``. The kept build times the whole with longer wires and
less repair than it builds each unit with, so its figure is set by paths inside units that meet in their own
estimate and when laid out (see `Paths of the kept build`_), not by the paths between units. The flat figure
is the one that the earlier runs give, and both figures are listed.

The kept build below read the RTL of commit 4c654ee and ran the script of commit a91d584. It uses the same
160 x 2P_256x32 and 64 x 2P_64x32 SRAM macros as runs D to G.

=====================================  ==================
Figure                                 Kept, 4c654ee
=====================================  ==================
Cells                                  3,046,763
Registers                              474,581
Area, cells and macros (mm\ :sup:`2`)  65.71
Slack, estimate of the layout (ns)     -2.12
Worst slack, ideal clocks, unrepaired  -4.04
Processor time (minutes)               5.2 (7.7 in all)
Wall time (minutes)                    6.9
Peak memory (GB)                       3.9 (6.7 in all)
=====================================  ==================

The first processor time and memory are those of synthesis alone. The figures in brackets also count
writing the netlist and timing the paths between units. Run G read an older RTL, so the two builds do not
compare cell for cell. In the kept build the estimate of each unit is within 0.14 ns of meeting the clock,
but the whole misses by 2.12 ns on a path inside ``fb_ctx`` (see `Paths of the kept build`_). Both builds
miss the clock, so ``make synth`` failed on both, and both read RTL older than release 1.0.

Most registers are the context stores. Every lane keeps its 9 banks of 41 contexts in flip-flops, and every
decoder lane keeps k beside them in a second store of the same shape. The loop reads a whole row of 9
candidates in one cycle, and each bank is below the 4,096 bits at which the RAM wrapper maps an array to a
macro.

Whole block against one lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder loop that limits ``make synth`` (-3.54 ns) meets the clock by 0.05 ns in ``make syn-unit
UNIT=fb_enc_lane``, and the decoder lane meets by 0.02 ns in ``make syn-unit UNIT=fb_dec_lane``. All three runs
read the RTL of commit cc62718, which gives the same figures as run D. The same loop paths were timed in the
netlists of the block and of the lane, with ideal clocks and wires from the placement density: the encoder's
forwarded context (``u_ctx.u_loop.update_range_q`` to ``u_ctx.u_loop.ra_q``, lane 1 of the block) and the
decoder's reconstruction (``u_dlane.d_rc_q`` to ``u_dlane.ra_q``, lane 2 of the block).

======================================  ==============  ==============  ==============  ==============
Figure                                  Encoder, block  Encoder, alone  Decoder, block  Decoder, alone
======================================  ==============  ==============  ==============  ==============
Cells on the path                                  114              72              77              82
Cells of the smallest drive                         58              46              67              43
Sum of the cell delays (ns)                      19.13           14.05           20.73           13.69
Mean load of a net on the path (fF)               17.0            18.3            20.9            16.0
Largest fan-out on the path                          7               8               8               8
Slack, ideal clocks (ns)                         -7.15           -2.09           -8.77           -1.71
======================================  ==============  ==============  ==============  ==============

The nets of these paths carry the same loads in both builds, and none drives more than 8 pins. The wire
figures of the estimate do not change with the die either: 2.098 fF a sink and 0.289 fF a micrometre of the
rough placement, over wires of 0.1697 fF and 0.515 ohm a micrometre, in the lane as in the block. Only the
clock tree grows, from 750 ps for the lane to 1,007 ps for the block, and it counts at the ports, not between
registers. The difference is in the logic itself. In the block the encoder path is built of 114 cells instead
of 72, and the decoder path mostly of cells of the smallest drive, so each cell is slower. On the block's
estimate of the layout the worst path (the same loop, lane 3) runs through 129 cells and arrives at 15.52 ns.

Synthesis judges first whether the clock is in reach. For the encoder lane alone it finds the clock loose, with
about 2.8 ns to spare in a build for speed, and spends that time on area down to 0.05 ns. For the block it
finds the clock out of reach and builds every path for a longer period (see `Timing figures`_), so all
sixteen loops come out late by about the same amount. How much they lose grows with the size of the build.
This holds for the runs of commit cc62718 and run D. It does not hold for run G: its log does not report the
clock out of reach, the aim leaves none of the period unused, and its miss of 0.68 ns is the decoder loop's
own path, about 70 cells from the bit fetch's zero count to the reconstructed pixel. Run H shortened that
path and meets.
The table gives the whole block at fewer lanes, synthesized by the script of ``make synth`` with LANES
overridden; no make target builds these, and they were run only to find the cause.

=====  ==========  ==========  ===========================================  ===============
Lanes       Cells  Slack (ns)  Worst path                                   Clock in reach
=====  ==========  ==========  ===========================================  ===============
1         353,657       -1.95  receive store read into the decoder's fetch  no
2         658,998       -1.47  encoder loop, residue of Rb                  yes
4       1,276,014       -2.27  encoder loop, residue of Rc                  no
8       2,486,981       -3.54  encoder loop, forwarded context to Ra        no
=====  ==========  ==========  ===========================================  ===============

The lanes meet alone with a few hundredths of a nanosecond, so any build that works less hard on them
misses. The following were checked and are not the cause of the 3.5 ns:

* Wires between units. A probe build in which every wire between the units of ``fb_top`` passes a register
  (a timing probe, not a design) still misses by 3.43 ns on the encoder loop, with the clock out of reach.
* The reset. One encoder lane behind ``fb_rst_sync`` misses by 0.04 ns, against 0.05 ns to spare without it,
  and the clock stays in reach.
* Merged registers. No register under ``keep`` was merged with another. Across lanes, 511 bits were merged,
  all in the encoder line buffers: the tags of the source slots, which the read DMA writes alike into every
  lane, so lanes 1 to 7 read the tags of lane 0. The flags that every unit sets after reset (``live_q``,
  ``active_q``), forty in the lanes and one in most other units, became one register. None of them lies on
  a loop path, and a layout unit by unit keeps them apart.
* Nets of high fan-out. The two largest of the 41 nets that drive many register pins are constants. The 706
  pins of constant 1 are mostly the kept copies of the low 8 bits of MAXVAL in the decoder's candidates, which
  are always one because the depth is at least 8 bits, and 454 pins take constant 0. Every other net of the
  list drives 23 register pins: the four bits of each decoder lane's NEAR register and one more net of the
  same lane. The decoder lane alone has the same seven nets.

Two paths between units miss the clock when the units are put together, although each unit meets alone,
because a unit run gives its ports the 2.5 ns of the block's own ports:

* The receive store's read data leaves ``fb_rxparse`` at 5.8 ns, the read time of its macro, and the decoder's
  fetch places it in the bit window and counts its zeros in the same cycle. With the data arriving at 5.8 ns
  the decoder lane alone misses by 0.42 ns; in the one-lane block it is the worst path.
* The write-back handshake runs from a decoder lane's offer (3.6 ns) through the write DMA's round-robin
  pick to the take, and back into the lane's concealment writer, whose run counter needs 8.9 ns after the
  take. ``fb_wdma`` alone with the lane's offer time and the take due at 3.6 ns misses by 2.30 ns.

Both need a register on one side of the interface. Neither sets the 3.5 ns: with all such paths cut, the block
misses by as much.

The block is laid out unit by unit, so the same script was also run with the layout's units kept as modules,
each built once as it is laid out (``fb_csr``, ``fb_rdma``, ``fb_rate``, ``fb_txmux``, ``fb_rxparse``,
``fb_wdma``, ``fb_linebuf``, ``fb_genc``, ``fb_pack``, ``fb_ctx`` and ``fb_dlane``). Each unit's own estimate in
that build is then within 0.11 ns of meeting the clock, but for the decoder lane's fetch of the receive store's
read data (-0.67 ns) and that read data leaving ``fb_rxparse`` (-0.25 ns). The timing of the whole across the
kept units, which takes longer wires and less repair, still misses by 3.09 ns, on ``u_seq.res_near_q`` to
``u_seq.maxval_res_q`` of an encoder lane, again with the clock out of reach. That trial read an older RTL than
run D and took 3.4 minutes and 2.5 GB against 16 minutes and 9 GB. The kept build is now a setting of
``make synth`` (see `Full design`_). On the RTL of commit 4c654ee it shows the same pattern: every unit's own
estimate is within 0.14 ns of the clock, and the timing of the whole misses by 2.12 ns inside a unit. Either
way the lane loops need margin of their own, beyond the few hundredths of a nanosecond with which they meet
alone, to meet the clock in the whole block.

Units
-----

Each unit was synthesized alone by ``make syn-unit UNIT=name``, every row on the RTL of release 1.0. The rows of
fb_txmux, fb_wdma, fb_rxparse and fb_dlane were measured on commit 0dfc93a, that of fb_dec_lane on commit 15d6c57,
the rows of fb_run, fb_ctx and fb_enc_lane on commit 9631a2b (run G above), and the other rows on commit 50a7b45
(run F). Each commit holds the RTL of release 1.0 of the unit in its row. ``fb_dlane`` is one decoder lane's loop
unit, ``fb_enc_lane`` and ``fb_dec_lane`` are one whole lane each. The ports of a unit carry the 2.5 ns delays of
the block's own ports. Inside the block a path between two units has one period for both parts, which no unit run
checks. The rows were measured with an earlier form of ``syn/fb.sdc``, in which a unit's ``rst_ni`` was a false
path and the ports had no load or driving cell.

===========  =======  ===================  ===========================  ==========
Unit           Cells  Area (mm\ :sup:`2`)  SRAM macros                  Slack (ns)
===========  =======  ===================  ===========================  ==========
fb_csr         5,301                0.096  none                               0.48
fb_rdma        7,519                0.121  none                               2.36
fb_linebuf    10,649                0.981  4 x 2P_256x32, 8 x 2P_64x32        1.03
fb_ctx       124,080                1.978  none                              -1.54
fb_run         7,383                0.083  none                               0.08
fb_genc        2,710                0.042  none                               0.25
fb_pack       12,174                0.569  4 x 2P_256x32                      0.47
fb_rate        3,568                0.044  none                               1.25
fb_txmux       1,146                0.017  none                               5.34
fb_rxparse    19,938                3.404  32 x 2P_256x32                     0.24
fb_dlane     196,322                2.748  none                               0.02
fb_wdma       22,183                0.339  none                               0.09
fb_enc_lane  149,930                3.576  8 x 2P_256x32, 8 x 2P_64x32        0.22
fb_dec_lane  211,210                3.716  8 x 2P_256x32                      0.03
===========  =======  ===================  ===========================  ==========

The fb_ctx row is not a timing of the unit by the estimate of the layout. In that run synthesis kept the RAM
wrapper of the context store as a module of its own and then timed the whole unit with longer wires and less
repair, which puts the loop's path from Ra into the update stage's scaled error (``u_loop.ra_bound_q`` to
``u_loop.u_err_scaled_q``) 1.54 ns short. The same unit meets inside fb_enc_lane by 0.22 ns, and laid out alone by
``make pnr`` it meets at the slow corner in the layouts of every release (see `Layout`_).

On the RTL of release 1.3 (commit 78945dc) ``make syn-unit UNIT=fb_ctx`` meets with 0.39 ns to spare on the
estimate of the layout (157,639 cells, 2.407 mm\ :sup:`2`). Its latest path runs from the context store's row
in view (``u_ctxmem.view_row_q``) into the loop's C residue (``u_loop.l_c_res_q``), and its worst recovery check
is 5.05 ns.

Margin of the loops
~~~~~~~~~~~~~~~~~~~

A lane that meets 80 MHz alone by a few hundredths of a nanosecond misses inside the block (see `Whole block
against one lane`_), so each lane was also synthesized at a period of 10.5 ns, with the same libraries and
constraints otherwise. These probes ran ``make syn-unit UNIT=name`` with ``SYN_SDC`` pointing at a copy of
``syn/fb.sdc`` whose period was changed, and no such copy is part of the repository.

===========  ===========  ===========  ===============  ================================================
Unit         Commit       Slack        Commit           Worst path of the later run
             cc62718      later
===========  ===========  ===========  ===============  ================================================
fb_enc_lane  -1.31 ns     -1.05 ns     4e4f3c4          loop stage, Ra to the update stage's scaled error
fb_dec_lane  -2.08 ns     +0.12 ns     15d6c57          forwarded bias flags into the reconstructed pixel
fb_dlane     -1.71 ns     +0.009 ns    5f03b94          zero count into the forwarded k
===========  ===========  ===========  ===============  ================================================

Commits 4e4f3c4 and 15d6c57 hold the logic of their lane of release 1.0. Commit 5f03b94 is fb_dlane before the late
take select and the split of its line control, which were not probed again. The best figure of the encoder lane was
+0.49 ns, on commit d29530f, before the later changes of the run unit and the residues. The decoder lane meets the
probe on the RTL of release 1.0, with 0.12 ns to spare (210,510 cells), where commit 1da4044 missed it by 0.07 ns.
Its four latest paths in that probe lie within 0.04 ns of each other: the forwarded bias flags into the
reconstructed pixel and into Ra, the beat placement of the bit fetch into its tail, and the k store's override into
the forwarded bias flags. The encoder lane misses the probe by 1.05 ns.

Probes of other changes to the decoder loop, none of them part of release 1.0, moved the figure by up to 1.8 ns
either way, with changes that made the logic shorter among those that came out later, so a single probe is a rough
guide to a change. The same RTL gives the same netlist: the probe of the decoder lane of release 1.0, run twice,
gave 0.12 ns both times.

Worst paths
-----------

Paths of the full design
~~~~~~~~~~~~~~~~~~~~~~~~

In run H, on the RTL of release 1.0, every path meets. The latest runs through the decoder loop of lane 6,
from the registered escape field of the code stage (``g_dec[6].u_dec_lane.u_dlane.u_loop.u_code.escape_raw_q``)
to the Ra register (``u_dlane.u_ctl.ra_q``) and the reconstructed pixel (``u_dlane.u_ctl.wr_pixel_q``), with
0.03 ns to spare. Next come the decoder's run index into the bit fetch's ready flag (``u_fwd.u_ctxmem.run_index_q``
to ``u_fetch.ready_q``, 0.05 ns) and the forwarding hit into Ra (``u_fwd.hit_q`` to ``u_ctl.ra_q``, 0.05 ns). The
receive port into a lane's packet descriptor meets by 0.37 ns and the APB read data by 1.55 ns. No encoder
path is among the worst groups. With ideal clocks and before repair the worst endpoint is the bit fetch's tail
(``g_dec[4].u_dec_lane.u_dlane.u_loop.limit_q`` to ``u_fetch.tail_o``, -3.56 ns), followed by the encoder's run
interruption quotient (``u_ctx.u_run.ri_ix_res_q`` to ``u_run.u_quot.offset_above_q``, -3.45 ns).
A flat build reports no path between two units as such. None of the four latest paths between registers
leaves its unit, so every path from a register of one unit to a register of another meets by at least
0.05 ns in run H. The latest path through two units ends at a port: a lane's packer read
(``g_enc[1].u_enc_lane.u_pack.u_read.fetch_valid_q``) through ``fb_csr`` to ``prdata_o``, 1.55 ns to spare.
The paths between units that the kept build measures are given under `Paths of the kept build`_, on the
RTL of commit 4c654ee.

In run G only the decoder loop misses the clock. Its worst path runs from the
registered zero count of the bit fetch (``g_dec[7].u_dec_lane.u_dlane.u_fetch.zeros_o``) to the reconstructed
pixel (``u_dlane.u_ctl.wr_pixel_q``) at -0.68 ns, and the next ones from the Rb copy of the read stage
(``u_dlane.u_loop.d_rb_q``) to ``wr_pixel_q`` and ``u_dlane.u_ctl.ra_q`` at -0.66 ns. Every other group of the
run's list meets: the receive port into the parser's header check by 0.04 ns and the receive port into a
lane's packet descriptor by 0.35 ns. No encoder path is among the worst. With ideal clocks and before repair
the worst endpoint is the decoder's run index (``u_dlane.u_fwd.u_ctxmem.run_index_q`` to
``u_fwd.run_j_after_q``, -4.57 ns). In run F the worst path was the decoder loop from ``u_dlane.ra_q`` to
``u_dlane.wr_pixel_q`` (-0.13 ns), followed by the forwarded bias flags (``u_fwd.pend_below_q``) into Ra
(-0.05 ns). In run E it was the receive store's read data, from a macro of ``u_rxparse`` into the decoder's bit
fetch (``u_dlane.u_fetch.tail_o``, -1.68 ns), which run F removed by registering the payload beat before it
is placed. The encoder loop's forwarded context into Ra, the worst path of runs A to D, left the list in run E.

In run D one group misses the clock: the encoder loop, from the update stage's
copy of the range (``g_enc[3].u_enc_lane.u_ctx.u_loop.update_range_q``) through the forwarded context of the
next pixel to the Ra register (``u_ctx.u_loop.ra_q``) and the reconstructed pixel (``u_ctx.px_data_q``), at
-3.54 ns. Every other group of the run's list meets: the receive port path into the parser by 0.64 ns and the
APB read data by 0.99 ns. With ideal clocks and before repair the worst endpoint is again the decoder lane's
loop, from ``g_dec[2].u_dec_lane.u_dlane.d_rc_q`` (-8.77 ns). Synthesis reports 41 nets that drive many register
pins, the largest the MAXVAL copy of a decoder candidate (706 pins).

In run C the two lane loops limit the clock, by almost the same amount. Names are relative to the lane
instance given in the first column, and the cells are those between the two registers or ports.

=============================  ================================  ==========================  =====  =====
Instance                       From                              To                          Cells  Slack
=============================  ================================  ==========================  =====  =====
``g_enc[1].u_enc_lane.u_ctx``  ``u_walk.res_near_q``             ``u_loop.p1_rc_res_q``         78  -4.15
``g_dec[6].u_dec_lane``        ``u_dlane.u_fwd.u_ctxmem``        ``u_dlane.u_fetch.tail_o``     85  -4.14
                               ``.run_index_q``
``u_rxparse.g_lane[6]``        ``rx_tdata_i`` (port)             ``u_lane.desc0_q``             23  -0.99
``g_enc[5].u_enc_lane``        ``u_pack.u_read.fetch_valid_q``   ``prdata_o`` (port)            13   2.29
=============================  ================================  ==========================  =====  =====

The first is the encoder loop of *Frogbit-LS design*, section "Loop unit": the walker's copy of the NEAR
residue feeds the residue of Rc modulo 2 NEAR + 1 that the next pixel needs. The second is the decoder loop,
from the run index in the decoder's context store through the k and code-length selection to the registered
window of the bit fetch. The third enters at the receive port and ends in a lane's packet descriptor. With
ideal clocks and before repair the worst endpoint is the decoder lane's Ra register
(``g_dec[2].u_dec_lane.u_dlane.ra_q``, from ``d_rc_q``, -9.66 ns). Synthesis also reports 39 nets that drive
many register pins, the largest the MAXVAL copy of a decoder candidate (546 pins), whose buffers it leaves to
layout.

No path of fb_rdma, fb_pack, fb_genc or fb_txmux is among the worst groups of run C. In run A the second
group was ``lines_ready_i`` to the beat address of fb_rdma (-2.56 ns). That path is gone, because the sideband
is registered and every lane's start address is computed before its line starts (see *Frogbit-LS design*,
section "Read DMA and line buffer").

In run B the worst path was the decoder loop (``u_fwd.u_ctxmem.run_index_q`` to ``u_fetch.tail_o``, -4.75 ns),
followed by the receive port path (-0.67 ns). In run A it was the encoder loop from the line's NEAR register
(``u_ctx.near_q`` to ``u_ctx.u_loop.ra_q``, -3.83 ns).

Paths of the kept build
~~~~~~~~~~~~~~~~~~~~~~~

In the kept build of commit 4c654ee the latest path of the whole lies inside ``fb_ctx``, in the encoder's run
interruption unit. It runs from the interruption type (``g_enc[0].u_enc_lane.u_ctx.u_run.ri_type_q``) to the
registered interruption error (``u_run.ri_write_err_q``), and is 2.12 ns short on the estimate of the layout
and 4.04 ns short with ideal clocks before repair, alike in all eight lanes. The unit's own estimate in the
same run has no path inside ``fb_ctx`` later than 0.08 ns before the clock (the loop's Ra bound into the
scaled error, ``u_loop.ra_bound_q`` to ``u_loop.u_err_scaled_q``), and the unit laid out alone meets (see
`Layout`_). The timing of the whole takes longer wires and less repair than the build of a unit, so this
figure, not a path between units, sets the miss of the kept build.

The paths that leave one unit and end in another were timed with ideal clocks before repair, as the figure
of -4.04 ns was. The worst are listed below. Instance names are those of ``fb_top``, and each path leaves
the first unit at the ports and the time given in the last column.

========================================  ==========================================  =====  ===================
From                                      To                                          Slack  Border
========================================  ==========================================  =====  ===================
``g_dec[5].u_dec_lane.u_linebuf``         ``u_wdma.u_setup.frame_end_q``              -3.00  ``lb_wb_desc_o``,
``.wbq_head_q``                                                                              ``lb_wb_height_o``
                                                                                             at 3.66 ns
``g_dec[5].u_dec_lane.u_linebuf``         ``g_dec[7].u_dec_lane.u_owe.next_q``        -2.19  the same, then the
``.wbq_head_q``                                                                              take of lane 7
``g_enc[0].u_enc_lane.u_linebuf``         ``u_ctx.u_walk.stage_src_sum_q``            -2.33  ``lb_word_src_o``,
``.out_rd_ptr_q``                         (and ``stage_above_sum_q``)                        ``lb_word_above_o``
                                                                                             at 1.94 ns
========================================  ==========================================  =====  ===================

The first two are the write-back handshake of `Whole block against one lane`_. In a decoder lane's line
buffer the head of the write-back queue picks the queued slot, and the slot picks its descriptor and height
(``wbq_q``, ``wb_desc_q`` and ``wb_height_q``). These leave ``fb_linebuf`` unregistered, 3.66 ns after the
edge, where the build of ``fb_wdma`` had been given 3.40 ns. The write DMA's setup then picks a lane round
robin, selects its descriptor and height and compares the next line with the height into
``frame_end_q``, which takes 11.3 ns more. The same pick makes the take, which passes the line buffer of
the picked lane (``cw_take_o``) back into its concealment writer, a part of ``fb_dec_lane`` outside the
units. A register on one side of this interface, the offer (``lb_wb_valid_o``, ``lb_wb_desc_o`` and
``lb_wb_height_o``) in ``fb_linebuf`` or the pick's inputs in ``fb_wdma``, takes about 3 ns of the line
buffer's logic out of these paths.

The third path, alike in every encoder lane, is the line buffer's read (``out_mem_q[out_rd_ptr_q]``) into the
walker of ``fb_ctx``. It crosses the border at 1.94 ns, earlier than the 2.5 ns for which ``fb_ctx`` is built,
and spends 12.4 ns inside ``fb_ctx``, so its miss is that of the unit's logic in the timing of the whole, not
of the interface.

Paths of the units
~~~~~~~~~~~~~~~~~~

On the RTL of release 1.0 fb_dec_lane meets by 0.03 ns, with the bit fetch's tail into Ra
(``u_dlane.u_fetch.tail_o`` to ``u_dlane.u_ctl.ra_q``) as its worst path, and fb_dlane by 0.02 ns, with the
forwarding hit into the reconstructed pixel (``u_fwd.hit_q`` to ``u_ctl.wr_pixel_q``).
fb_enc_lane meets by 0.22 ns, with the loop's select of the next pixel into the run unit's interruption type
(``u_ctx.u_loop.l_x_q`` to ``u_ctx.u_run.ri_type_q``) as its worst path. fb_run alone meets by 0.08 ns, from
the interruption pixel (``ri_ix_q``) to its symbol output port, which inside the lane is a register of fb_ctx.
The worst path of fb_wdma runs from its container register through the shift into the beat store, that of
fb_genc from the ``pack_tok_ready_i`` port into the output stage, and that of fb_pack from the
``genc_tok_len_i`` port through the token shift into the coded accumulator. Inside the lane both ports are
driven by registers.

The two loops are the paths that limit the clock. The others are a shift, an add or a select, well short of
the period, and sit near zero because synthesis spends the spare time on area (see `Timing figures`_).

Layout
------

Each unit is laid out alone by ``make pnr UNIT=name``, which then proves its routed netlist equal to its RTL
(see `Equivalence`_). ``make pnr`` lays out the fifteen units in turn, checks the results of all of them,
proves every routed netlist, and then runs the checks of `Netlist simulation`_ on the whole-block netlist of
``make synth`` at the default parameters, so it fails where ``make synth`` has not run. A part that fails does
not stop the others, and the target names each failed part and fails. Synthesis builds the unit at its default
parameters, or at those of its instance in the default build for the two units of the decoder lane that no
other unit holds (see `Layout with the reset and port constraints`_), against the slow-corner library and
``syn/fb.sdc``, and the stock OpenROAD flow scripts of the IHP SG13G2 platform take that netlist through
floorplan, placement, clock tree, routing and fill to GDS, with the settings of ``syn/pnr/config.mk``. The tools that run each step, and the netlists and logs that every unit leaves in
``build/pnr``, are listed in ``tools/README.rst``.

The constraints are those of synthesis (see `Constraints`_), with nothing added for layout. Timing is checked
at two corners, slow (1.08 V, 125 C) and fast (1.32 V, -40 C for the cells and -55 C for the SRAM macros,
whose library has no -40 C view), for setup, hold, recovery and removal, on parasitics extracted from the
routed layout. Hold is repaired to 0.2 ns of slack (``HOLD_SLACK_MARGIN``) so that the fast corner keeps a
margin.

Before placement the reset is still one unbuffered net that drives every register, so the floorplan and the
global placement time data pins only (``syn/pnr/reset_untimed.tcl``). The constraints that a step writes
keep that setting, so ``syn/pnr/reset_timed.tcl`` restores it at the end of each of the two steps. From the
repair after global placement on, which buffers the reset net as it does every net of high fan-out,
recovery and removal are timed in every step.

Floorplans are sized by utilization: 45% of the core for the units of standard cells, 30% for the units with
SRAM macros, and 15% for fb_txmux, whose 1,192 port bits and not its 1,146 cells set its die. The flow's macro
placer places the macros with a halo of 20 um. Their VDD!, VDDARRAY! and VSS! pins on Metal4 are joined by
Metal5 stripes (2 um wide, every 20 um) to the TopMetal1 stripes of the core grid. Only fill cells are
inserted, because the kit's decap cells break its rule M1.b. The reset synchronizer fb_rst_sync has three
cells, which would leave a core too small for the platform's power ring, so its die is fixed at 140 um square
with a core of 100 um, 20 um inside the die.

A unit passes when every signal net with two or more pins is routed, the router reports no DRC violation,
no setup, hold, recovery or removal slack is negative at either corner, and every asynchronous reset pin that
``rst_ni`` reaches has a timed recovery and removal check at both corners (registers without a reset have
that pin tied off). The ``rst_ni`` of fb_rst_sync is the block's asynchronous reset, a false path in
``fb_top``. Laid out alone, the synchronizer holds no ``u_rst_sync``, so the constraints give that pin the
input delay of a unit's reset release, and its two registers are held to recovery and removal against a
clocked release, which is more than the block needs. The setup and hold figures are the worst of
all checks of their kind, so they include recovery and removal. ``syn/pnr/results.py`` checks this on the
reports of each unit, writes one line a unit to ``build/pnr/results.txt``, and fails on a report that is
missing, lacks a figure or has a line that it cannot read.

The layouts of the tables below were made with an earlier form of ``syn/fb.sdc``, in which ``rst_ni`` was a
false path in every run and the ports had no load or driving cell, so they give no recovery or removal
figures.

Every unit was laid out at full size, at its default parameters (LANES 8, MAX_BITS 16 where it has them), and every
unit passes. Each row was measured by ``make pnr UNIT=name`` on the RTL of release 1.0 (commit b585307), with the
synthesis by parts of the lane units. The rows of the other ten units equal those of their earlier runs on the same
RTL of each unit (commits 69a404f, 34350b6 and 60f363c), but for the time. The lane units fb_ctx and fb_dlane are
synthesized for layout by parts, with their registers kept as written and without the rewrites that are hardest to
prove, so that their routed netlists can be proved equal to the RTL (see `Equivalence`_). Their synthesis cells are
the sum over the parts and the top. Cells are counted after layout without fill cells, so they include the flow's
port, repair, clock tree and hold buffers, tie cells and antenna diodes. Area is that of the cells and macros, and
utilization is that area over the core. Slack is in nanoseconds. Time is the wall time of synthesis and layout
together, taken while other heavy jobs shared the machine.

==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
Unit        Size  Synthesis  Cells    Macros  Area            Util.  Setup  Hold   Setup  Hold   DRC  Time
                  cells                       (mm\ :sup:`2`)  (%)    slow   slow   fast   fast        (min)
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
fb_txmux    full      1,146    2,693       0           0.030   25.8  6.465  0.768  6.928  0.200    0    1.8
fb_rate     full      3,564    4,478       0           0.053   54.5  3.209  0.224  6.986  0.199    0    1.6
fb_genc     full      2,709    3,898       0           0.056   59.6  6.156  0.213  8.405  0.196    0    2.2
fb_csr      full      5,331    8,454       0           0.131   61.5  2.503  0.258  5.441  0.202    0    2.4
fb_rdma     full      7,519   10,934       0           0.158   59.2  4.178  0.228  6.945  0.196    0    2.1
fb_wdma     full     22,212   34,327       0           0.462   61.5  3.474  0.455  5.719  0.175    0    3.2
fb_pack     full     12,199   18,308       4           0.635   33.5  5.156  0.362  6.792  0.102    0    3.5
fb_linebuf  full     10,645   20,041      12           1.087   33.3  5.468  0.161  7.200  0.110    0    5.0
fb_rxparse  full     19,977   46,924      32           3.688   32.5  0.973  0.303  6.207  0.113    0   11.7
fb_run      full      7,357    8,831       0           0.097   52.6  1.236  0.260  4.780  0.175    0    2.1
fb_ctx      full    125,280  183,245       0           2.647   59.2  0.695  0.529  6.453  0.156    0   13.3
fb_dlane    full    204,911  271,279       0           3.625   57.2  0.601  0.812  5.901  0.173    0   25.2
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====

The units with SRAM macros hold the least hold slack at the fast corner, because the macros' own hold times
at their pins (0.31 ns at the fast corner) must be covered by buffers. In a first run of fb_linebuf, on
commit cc62718, the hold repair after global routing met 0.2 ns on its estimate of the wires, but the routed
layout missed hold at a macro address pin by 0.035 ns at the fast corner. Hold is therefore checked on the
extracted routed layout before fill, and where it is missed it is repaired there and the layout is routed
again (``syn/pnr/route_hold.tcl``). In the runs of the table every routed layout met hold before fill, the
least being fb_linebuf with 0.068 ns, so the step changed nothing.

On the RTL of release 1.0 the least setup slack is that of fb_dlane, 0.60 ns at the slow corner, and then that of
fb_ctx, 0.70 ns. These two units hold the loops that set the clock. Each is synthesized for layout by parts, so
that it can be proved by parts (see `Proof of the lane units by parts`_): every module that its top instantiates is
synthesized alone, at the parameter values of its instance, and the top is synthesized with those modules as black
boxes. The netlists are joined into one, which the layout places and routes flat. A part's ports are constrained as
a unit's are, with a fifth of the period outside on each side, and the layout times and repairs the joined netlist
across the parts. Alone, fb_dlane_loop misses the clock on the estimate of synthesis by 2.07 ns, on a path without
a register from ``forward_hit_i`` to ``rx_o``. Its input comes from a register of fb_dlane_fwd, and laid out with
the rest of the unit the path meets. The earlier synthesis of each whole unit, with the parts kept in place, left
0.085 ns (fb_dlane) and 0.171 ns (fb_ctx) after layout. The packet read data of fb_dlane (``rxp_rd_data_i``), which
inside the block is the read data of the receive parser's SRAM macro and arrives about 7.2 ns after the clock, is
registered before the bit fetch places it, so no path from that port runs through the fetch's logic.

Layout of the color RTL
~~~~~~~~~~~~~~~~~~~~~~~

The units whose RTL changed for three-component color were laid out again by ``make pnr UNIT=name``, at full
size and at their default parameters (COLOR 1), with the flow, settings and constraints of release 1.0. The
RTL of every row is that of commit 314c391. fb_csr, fb_ctx and fb_dlane were laid out on commit 15888fb,
whose RTL of these three units is the same, and the other units on commit 314c391. fb_txmux, fb_rate and
fb_genc were laid out as well, so that every unit of the block has a layout on this RTL. The logic of these
three did not change, and the configuration input of fb_rate and fb_genc grew by the color fields, which
neither reads. fb_txmux gives the figures of release 1.0 but for the time. The columns are those of the
table above.

==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
Unit        Size  Synthesis  Cells    Macros  Area            Util.  Setup  Hold   Setup  Hold   DRC  Time
                  cells                       (mm\ :sup:`2`)  (%)    slow   slow   fast   fast        (min)
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
fb_txmux    full      1,146    2,693       0           0.030   25.8  6.465  0.768  6.928  0.200    0    1.4
fb_rate     full      3,568    4,445       0           0.053   54.3  2.810  0.340  6.799  0.197    0    1.5
fb_genc     full      2,706    3,874       0           0.056   59.6  4.804  0.756  8.158  0.196    0    1.3
fb_csr      full      6,650   10,593       0           0.165   62.1  2.147  0.251  5.477  0.190    0    2.0
fb_rdma     full      7,859   11,534       0           0.166   59.1  3.830  0.239  6.904  0.189    0    1.6
fb_wdma     full     22,340   34,702       0           0.464   61.6  3.152  0.347  5.663  0.193    0    2.4
fb_pack     full     12,164   18,137       4           0.634   33.6  4.547  0.512  6.717  0.143    0    3.3
fb_linebuf  full     18,438   37,870      24           2.489   32.9  4.643  0.446  7.200  0.084    0    5.3
fb_rxparse  full     20,363   51,224      32           3.762   33.1  0.353  0.635  5.912  0.147    0    7.2
fb_run      full      8,990   11,361       0           0.122   54.9  1.431  0.262  4.803  0.198    0    1.7
fb_ctx      full    156,541  218,506       0           3.107   57.8  0.149  0.717  6.319  0.137    0    8.7
fb_dlane    full    213,756  281,708       0           3.772   57.2  0.171  0.486  5.877  0.153    0   13.3
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====

Every unit of the table passes. fb_linebuf holds 16 x 2P_256x32 and 8 x 2P_64x32 macros, where it held 4 and 8 on
the RTL of release 1.0, for the rows of three components, and keeps the least hold slack at the fast corner, 0.084
ns above zero. fb_rxparse keeps 0.353 ns of setup slack at the slow corner, where it kept 0.973 ns. The lane units
hold the least setup slack at the slow corner, as on the RTL of release 1.0, but with less of it. fb_ctx grew from
183,245 to 218,506 cells and keeps 0.149 ns where it kept 0.695 ns, and fb_dlane grew from 271,279 to 281,708 cells
and keeps 0.171 ns where it kept 0.601 ns. A layout of fb_dlane on commit 07a976b, whose decoder loop adds Ra to a
sum of the other operands formed ahead of it, kept 0.474 ns at the slow corner (281,562 cells, no DRC violation,
0.165 ns of hold slack at the fast corner). That change was reverted in commit 314c391, and the whole block built
from it had missed the clock by 1.34 ns (run K of `Full design`_).

Release 1.1 changes the RTL of two units after commit 314c391: fb_dlane (the k store's view and the escape
value of runs O and P) and fb_rdma (the frame numbering after a re-enable). Both were laid out again on
commit 32a6db3 by ``make pnr UNIT=name``. The other ten units keep their layouts of the table above, whose RTL
is the same.

==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
Unit        Size  Synthesis  Cells    Macros  Area            Util.  Setup  Hold   Setup  Hold   DRC  Time
                  cells                       (mm\ :sup:`2`)  (%)    slow   slow   fast   fast        (min)
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====
fb_rdma     full      7,852   11,536       0           0.166   59.8  3.770  0.238  6.963  0.188    0    4.2
fb_dlane    full    213,031  283,570       0           3.772   57.3  0.368  0.345  5.378  0.159    0    9.7
==========  ====  =========  =======  ======  ==============  =====  =====  =====  =====  =====  ===  =====

Both pass. fb_dlane keeps 0.368 ns of setup slack at the slow corner, where it kept 0.171 ns on commit 15888fb.

Layout with the reset and port constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit was laid out by one run of ``make pnr`` on commit d1b52a1, whose RTL is that of release 1.4, with the
constraints of `Constraints`_, at full size and at its default parameters, and with the flow and settings of
`Layout`_. The repair of fb_dlane keeps the setup margin of 0.1 ns (``SETUP_SLACK_MARGIN`` in
``syn/pnr/config.mk``) that it was given on release 1.2, when its layout without it missed by 0.044 ns on the
decoder loop; the other units use none. The setup and hold figures include the recovery and removal checks, which
are also given alone. Reset pins counts the asynchronous reset pins that ``rst_ni`` reaches, each with a recovery
and removal check at both corners. The synthesis cells of fb_ctx and fb_dlane are the sums over their parts. The
other columns are those of the tables above.

The decoder lane's line buffer (fb_linebuf with DECODER 1) and owed-line unit (fb_dlane_owe) lie in no unit of the
earlier tables, so they are laid out as units of their own, fb_linebuf_dec and fb_dlane_owe, at the parameters of
their instance in the default build: LANES 8, MAX_BITS 16, DECODER 1 and COLOR 1 for the line buffer, and COLOR 1
and SLOT_W 4 for fb_dlane_owe. The reset synchronizer fb_rst_sync is laid out as a unit of its own on a fixed
die. Outside the fifteen units the default build holds no macro and no register, only the gates of fb_top and the
lane wrappers fb_enc_lane and fb_dec_lane that join the lanes' busy, leave, stop and tag-hold flags. The fb_pack and fb_dlane of lanes 1 to 7 differ from the laid-out
ones in LANE alone, which fb_pack puts into its packet header as the stripe number and fb_dlane does not read.

==============  =========  =======  ======  =====  =====  =====  =====  ======  ======  =====  =====  ======  ======  =====  ===  =====
Unit            Synthesis  Cells    Macros  Area   Util.  Setup  Hold   Recov.  Remov.  Setup  Hold   Recov.  Remov.  Reset  DRC  Time
                cells                       (mm2)  (%)    slow   slow   slow    slow    fast   fast   fast    fast    pins        (min)
==============  =========  =======  ======  =====  =====  =====  =====  ======  ======  =====  =====  ======  ======  =====  ===  =====
fb_rst_sync             3        9       0  0.000    1.8  6.025  0.589   6.025   0.589  6.428  0.207   6.428   0.207      2    0    1.1
fb_txmux            1,146    2,666       0  0.029   25.7  5.707  0.302   5.707   0.769  6.292  0.201   6.292   0.284      9    0    1.5
fb_rate             3,572    4,491       0  0.053   54.5  2.507  0.293   4.584   0.652  5.849  0.200   5.849   0.213    232    0    2.2
fb_genc             2,715    3,872       0  0.056   60.2  5.469  0.265   5.532   0.618  6.217  0.166   6.217   0.220     17    0    3.9
fb_csr              7,411   11,970       0  0.188   62.6  2.271  0.272   2.796   0.741  5.050  0.179   5.050   0.266  1,761    0    4.3
fb_rdma             7,605   11,227       0  0.163   59.7  3.738  0.289   4.388   0.847  5.737  0.199   5.737   0.304    522    0    2.2
fb_wdma            22,631   34,000       0  0.462   62.5  3.006  0.364   3.623   0.752  5.444  0.192   5.444   0.245    296    0    2.3
fb_pack            12,178   18,113       4  0.636   33.6  3.818  0.389   3.818   0.800  5.525  0.159   5.525   0.277    248    0    4.4
fb_linebuf         18,415   37,880      24  2.490   32.9  3.435  0.463   3.435   1.732  5.370  0.067   5.370   0.628    123    0    5.7
fb_rxparse         21,148   47,769      32  3.704   32.5  0.439  0.139   0.439   1.915  4.081  0.102   4.081   0.679  2,643    0    3.2
fb_run              9,012   11,531       0  0.122   55.1  0.963  0.314   4.616   0.789  4.659  0.169   5.863   0.277     55    0    1.1
fb_ctx            156,648  218,172       0  3.096   57.4  0.203  0.439   1.084   1.136  4.414  0.151   4.414   0.392    661    0    4.4
fb_dlane          212,876  280,416       0  3.766   57.1  0.465  0.642   0.836   1.346  4.306  0.168   4.306   0.473  1,216    0    7.7
fb_linebuf_dec     22,446   49,087      32  3.737   32.5  0.822  0.449   0.849   2.116  4.265  0.064   4.265   0.799    240    0    4.2
fb_dlane_owe        1,132    1,607       0  0.022   60.0  4.837  0.318   5.896   0.711  6.373  0.195   6.373   0.260      2    0    0.9
==============  =========  =======  ======  =====  =====  =====  =====  ======  ======  =====  =====  ======  ======  =====  ===  =====

Every unit passes, with no router DRC violation and no negative slack of any kind at either corner, and
``make pnr`` proved every routed netlist equal to its RTL in the same run (see `Equivalence`_). The least setup
slack at the slow corner is that of fb_ctx, 0.203 ns, and then in fb_rxparse a recovery check at the end of the
reset tree (0.439 ns) and fb_dlane (0.465 ns, where the layout of release 1.2 had 0.013 ns). With the
reconstruction cases of its loop kept apart, fb_dlane has 3,808 fewer cells after layout than on release 1.2 and
0.018 mm\ :sup:`2` less area. The least hold slack is that of fb_linebuf_dec at the fast corner, 0.064 ns, and
then that of fb_linebuf, 0.067 ns. The times are wall times of synthesis and layout together, with the whole
test suite sharing the machine. The units whose RTL did not change since release 1.3 gave the same figures as
their earlier layouts.

The following were not run for the layouts: the kit's own DRC and LVS decks (the only DRC figure is the
router's), a typical corner, power analysis beyond the flow's own reports, and any build other than the
default parameters.

Not run
-------

The following were not run, and no figure of this document comes from them:

* layout of the whole block, and timing between units after layout;
* power analysis beyond the layout flow's own reports;
* the PDK's own DRC and LVS decks;
* synthesis by ``make synth`` of any build other than LANES 8 and MAX_BITS 16 (the builds at fewer lanes of
  `Whole block against one lane`_ and the reduced build of `Netlist simulation`_ used the same script by
  hand or by their own targets).

Equivalence and netlist simulation
----------------------------------

A netlist is signed off by two checks of its own. The equivalence check proves that the netlist of a unit
computes what the unit's RTL computes, at the unit's ports and at the pins of its SRAM macros. The netlist
simulation runs the whole block as gates, from unknown state, in the top-level testbench. The tools, their
versions and the settings of each run are listed in ``tools/README.rst``.

Equivalence
~~~~~~~~~~~

``make eq UNIT=name`` proves a unit's netlist equal to the RTL of the same unit at the parameters that it is laid
out with (see `Layout`_). The netlist defaults to the routed netlist of ``make pnr`` (``build/pnr/UNIT/final.v``),
with the stages that its synthesis kept, and ``make eq-all`` runs every unit in turn. Registers are matched freely,
so synthesis may merge, copy or recode them. The SRAM macros are black boxes whose pins are compared. The reference
of fb_ctx, fb_dlane, fb_linebuf, fb_pack, fb_rdma, fb_rxparse and fb_wdma holds unknown values, all of them the
value that a case statement gives when none of its arms matches (2 to 8 such statements a unit). The check lets the
netlist put any value there, so it says nothing of what the netlist does when no arm of such a case matches. The
block has one clock, ``clk_i``, and every register and macro of the reference is checked to be clocked by it. An
undecided proof, a proof that runs out of its budget of 3,600 s, or a job that the tool refuses fails the check. The
lane units fb_ctx and fb_dlane are proved from a reset by default (``EQ_RESET=rst_ni=0``), the other units from any
power-up state.

Until the layout flow had written its netlists, the check was run on netlists that ``make eq-syn`` writes
with the same script, libraries and constraints as ``make syn-unit``. Each row below is one run of
``make eq UNIT=name NETLIST=build/eqsyn/name/name.v STAGES=build/eqsyn/name/stages`` on the RTL of commit
cc62718.

===========  =======  ===========================  ===========  ==========  ========  ==========
Unit           Cells  SRAM macros                  Output bits  Macro pins  Time (s)  Result
===========  =======  ===========================  ===========  ==========  ========  ==========
fb_txmux       1,152  none                                 141           0         3  equivalent
fb_rate        3,568  none                                  40           0         4  equivalent
fb_genc        2,710  none                                 134           0         4  equivalent
fb_csr         5,301  none                                 614           0         9  equivalent
fb_rdma        7,519  none                                 418           0         7  equivalent
fb_wdma       22,229  none                                 382           0        17  equivalent
fb_pack       12,174  4 x 2P_256x32                        160       1,232        23  equivalent
fb_rxparse    19,783  32 x 2P_256x32                     2,179       9,856        27  equivalent
fb_linebuf    10,649  4 x 2P_256x32, 8 x 2P_64x32          607       1,920         7  equivalent
fb_run         6,147  none                                 177           0        54  equivalent
fb_ctx       116,128  none                                 351           0     3,587  no answer
fb_dlane     163,370  none                                 294           0     1,904  no answer
===========  =======  ===========================  ===========  ==========  ========  ==========

Neither lane unit was proved from a netlist of the default synthesis, so both checks failed (exit 2). The
proof of fb_ctx ran out of its budget with 46 output bits still open. That of fb_dlane stopped on its own,
because it found no relation between the registers of the two designs from an arbitrary power-up state. A
second run of fb_dlane from a reset (``EQ_RESET=rst_ni=0``, budget 3,000 s) ran out of its budget after
2,929 s, again without a relation between the registers.

``make eq-syn UNIT=name EQ_SYN_PROVABLE=1`` synthesizes a unit with its registers kept as written and without
the rewrites that are hardest to prove. Both lane units were proved equal to the RTL from such netlists,
with the same keys as above.

===========  =======  =============  ================  ========  ==========
Unit           Cells  Area (mm2)     Slack, estimate   Time (s)  Result
===========  =======  =============  ================  ========  ==========
fb_ctx       122,221  1.908 (+3.9%)  0.29 ns (0.05)         285  equivalent
fb_dlane     162,556  2.435 (-0.4%)  0.004 ns (0.11)      1,672  equivalent
===========  =======  =============  ================  ========  ==========

The area and slack in parentheses compare with the default synthesis of the table above.

Output bits are the unit's output ports, bit by bit, and macro pins the input pins of its SRAM macros, each
proved to carry the same value in the netlist as in the RTL at every cycle. The times are wall times on a
machine shared with other jobs. Two runs on changed copies of a netlist show what the check sees. These
are deliberate test changes, made to copies and never to the product:

* in a copy of the fb_genc netlist one two-input NAND was made a NOR. ``make eq`` found the difference at
  ``genc_tok_bits_o[3]`` and failed with exit 1 (not equivalent);
* in a copy of the fb_txmux netlist a buffer was put behind a register at an output, a clock buffer before
  three registers, and one antenna, two fill and two decap cells were added, as the layout flow adds them.
  ``make eq`` proved it equal. The fill and decap cells have no pins and are dropped, and the antenna cell
  only loads its net.

The routed netlists of ``make pnr`` (``build/pnr/UNIT/final.v``, with the stages of the same synthesis) were
checked by one run of ``make eq-all`` on the RTL of release 1.0 (commit b585307), which proved all twelve units
equal to their RTL in 1,137 s. They hold the buffers, hold delay cells and resized cells of layout. fb_ctx and
fb_dlane are proved by parts (see `Proof of the lane units by parts`_), and their time is the wall time of every
proof of the unit, two at a time. Every proof read its stages. In seven units the stages left some proof points
undecided within their share of the run, and the search decided them.

===========  =======  ===========================  ===========  ==========  ========  ==========
Unit           Cells  SRAM macros                  Output bits  Macro pins  Time (s)  Result
===========  =======  ===========================  ===========  ==========  ========  ==========
fb_txmux       2,693  none                                 141           0         1  equivalent
fb_rate        4,478  none                                  40           0         2  equivalent
fb_genc        3,898  none                                 134           0         2  equivalent
fb_csr         8,454  none                                 614           0         3  equivalent
fb_rdma       10,934  none                                 418           0         6  equivalent
fb_wdma       34,327  none                                 382           0        40  equivalent
fb_pack       18,308  4 x 2P_256x32                        160       1,232        11  equivalent
fb_linebuf    20,041  4 x 2P_256x32, 8 x 2P_64x32          607       1,920         5  equivalent
fb_rxparse    46,924  32 x 2P_256x32                     2,179       9,856        26  equivalent
fb_run         8,831  none                                 177           0        20  equivalent
fb_ctx       183,245  none                                 351           0        70  equivalent
fb_dlane     271,279  none                                 294           0       934  equivalent
===========  =======  ===========================  ===========  ==========  ========  ==========

The layouts of `Layout with the reset and port constraints`_ were checked by one run of ``make eq-all`` on
commit d9e122c, which proved all fourteen routed units equal to the RTL of release 1.2 in 360 s, beside a run of
the test suite. Every proof read its stages, or was decided by the search where its stages left points open. The
proofs of the parts of fb_dlane took 309 s, 275 s of them for fb_dlane_loop, those of fb_ctx 33 s, and those of each other
unit 0 to 16 s. The layout of fb_dlane in the table, made on commit fa0a51a, was proved again by ``make eq
UNIT=fb_dlane``, with fb_dlane_loop in 460 s beside a synthesis of the whole block. The reference of
fb_linebuf_dec holds an unknown value at three selects, those of the next ``line_xform_q``, ``wbq_count_q`` and
``out_count_q``, so the check lets the netlist put any value where one of them is chosen.

The layout of fb_wdma on commit 2bb71fd (34,000 cells, 382 output bits) was proved equal to the RTL of release
1.3 by ``make eq UNIT=fb_wdma`` in 10 s. Its ladder over the synthesis stages ran out of its budget with 2,623
compare points open, and the verdict came from the proof without the stages, which passed with exit 0, as for
fb_rdma on release 1.1. With the other thirteen units proved on commit d9e122c, whose RTL of them is the same,
the routed netlists of all fourteen units are equal to the RTL of release 1.3.

The layouts of release 1.4 (commit d1b52a1) were proved by the same run of ``make pnr`` that made them, which
proves every routed unit after the last layout. All fifteen units, the reset synchronizer among them (9 cells, one
compare point), were proved equal to the RTL of release 1.4, beside a run of the test suite. The proof of
fb_dlane_loop, whose reconstruction cases are now kept apart, took 502 s.

==============  =======  ============================  ===========  ==========  ========  ==========
Unit              Cells  SRAM macros                   Output bits  Macro pins  Time (s)  Result
==============  =======  ============================  ===========  ==========  ========  ==========
fb_linebuf_dec   49,087  32 x 2P_256x32                        864       9,856         3  equivalent
fb_dlane_owe      1,607  none                                   68           0         0  equivalent
==============  =======  ============================  ===========  ==========  ========  ==========

The lane units were first laid out with the default synthesis, on commit cc62718, and their routed netlists were
not proved from a reset (``EQ_RESET=rst_ni=0``) within a budget of 3,000 s. fb_ctx ended with 60 output bits open,
and fb_dlane without a relation between the registers. ``make pnr`` therefore synthesizes the two lane units with
their registers kept as written and without the rewrites that are hardest to prove, as ``EQ_SYN_PROVABLE`` does. On
an RTL older than release 1.0, whose fb_ctx is that of release 1.0, a routed fb_ctx of that synthesis (183,513
cells) was proved whole in 2,320 s, and fb_dlane (281,208 cells) was not proved, because the search found no
relation between the registers within the budget. fb_dlane was therefore laid out from a synthesis that kept its
parts in place, and proved by parts.

On the RTL of release 1.0 the proof of a routed fb_ctx of the whole-unit synthesis (181,173 cells) gave no answer
within its budget of 3,600 s (exit 2). fb_ctx was then laid out with its parts kept in place, as fb_dlane was, and
the proofs of its parts ran without stages (see `Proof of the lane units by parts`_). All but fb_ctx_walk were
proved, and fb_ctx_walk gave no answer within 1,800 s. Both lane units are now synthesized by parts, each part with
stages of its own, and are proved by parts as described below.

The cells are those of the routed netlist, as the layout flow reports them, and every row is from the layouts of
`Layout`_ on the RTL of release 1.0. The routed fb_txmux netlist holds 1,431 buffers and 138 hold delay cells that
synthesis did not place.

On the color RTL the units laid out again (see `Layout of the color RTL`_) were each checked by one run of
``make eq UNIT=name`` on their routed netlists, with the RTL of commit 314c391, the default budget of 3,600 s a
proof and the same keys as above. Every proof read its stages. The references of fb_rdma, fb_wdma, fb_pack,
fb_linebuf and fb_rxparse, and of the parts fb_ctx_walk, fb_ctx_seq, fb_dlane_ctl and fb_dlane_seq, hold the
unknown value of a case statement that no arm matches, as on the RTL of release 1.0.

===========  =======  ============================  ===========  ==========  ========  ==========
Unit           Cells  SRAM macros                   Output bits  Macro pins  Time (s)  Result
===========  =======  ============================  ===========  ==========  ========  ==========
fb_txmux       2,693  none                                  141           0         3  equivalent
fb_rate        4,445  none                                   40           0         3  equivalent
fb_genc        3,874  none                                  134           0         3  equivalent
fb_csr        10,593  none                                  874           0         4  equivalent
fb_rdma       11,534  none                                  420           0         5  equivalent
fb_wdma       34,702  none                                  382           0        40  equivalent
fb_pack       18,137  4 x 2P_256x32                         160       1,232        12  equivalent
fb_linebuf    37,870  16 x 2P_256x32, 8 x 2P_64x32          872       5,616        10  equivalent
fb_rxparse    51,224  32 x 2P_256x32                      2,211       9,856        14  equivalent
fb_run        11,361  none                                  289           0        26  equivalent
fb_ctx       218,506  none                                  354           0        72  equivalent
fb_dlane     281,708  none                                  320           0       738  equivalent
===========  =======  ============================  ===========  ==========  ========  ==========

fb_ctx and fb_dlane were proved by parts, as described below, and their time is that of the whole run. In
fb_ctx the layout link, the five parts (fb_ctxmem 34 s, fb_ctx_walk 26 s, fb_ctx_loop 16 s, fb_run 10 s and
fb_ctx_seq 6 s, each from the reset) and the top (3,888 part pins and 354 output bits) were each proved
equal. In fb_dlane the layout link, the ten parts and the top (3,339 part pins and 320 output bits) were each
proved equal. fb_dlane_loop took 718 s, and every other part of fb_dlane took 51 s or less (fb_dlane_fetch
51 s, fb_dlane_fwd 34 s). With every unit of the block laid out and proved on the RTL of commit 314c391, the
routed netlists of all twelve units are equal to their RTL.

The two units laid out again for release 1.1 (commit 32a6db3) were checked the same way. fb_rdma (11,536
cells, 420 output bits) is equivalent in 4 s. Its ladder over the synthesis stages ran out of its budget
with 270 compare points open in two runs, and the verdict came from the proof without the stages, which
passed with exit 0. fb_dlane (283,570 cells) is equivalent by parts in 21 minutes beside a run of the test
suite: the layout link, the ten parts and the top were each proved, every part read its stages, and
fb_dlane_loop took 1,218 s, fb_dlane_fwd 96 s and every other part 68 s or less. With the other ten units
proved on commit 314c391, whose RTL of them is the same, the routed netlists of all twelve units are equal to
the RTL of release 1.1.

Proof of the lane units by parts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

fb_ctx and fb_dlane are proved in parts, because no proof of either whole routed unit against its RTL ended within
its budget on the RTL of release 1.0. The parts of a unit are the modules that its top instantiates. On the RTL of
release 1.0 they are fb_ctx_seq, fb_ctxmem, fb_ctx_walk, fb_ctx_loop and fb_run in fb_ctx, and fb_dlane_seq,
fb_dlane_line, fb_dlane_fetch, fb_dlane_above, fb_dlane_nbr, fb_dlane_fwd, fb_dlane_loop, fb_dlane_run,
fb_dlane_rint and fb_dlane_ctl in fb_dlane. The list is read from the RTL of the unit at every run, so a part that
is added or removed there is followed.

Synthesis for layout builds each part alone, at the parameter values of its instance in the unit, and then
the top with every part as a black box. Each of these runs keeps the registers as written and writes the
stages of the one module that it builds. The netlists of the parts and the top are joined into the netlist
that the layout flow reads, so every stage folder describes a module of the netlist that is laid out. The
join fails if the top instantiates a part at other parameter values than those of its RTL instance, or a part
other than once. The layout flow reads the netlist flat, so placement and routing are not bounded by the
parts.

``make eq UNIT=name`` then proves two links, each by proofs of its own:

#. The routed netlist is proved equal to the synthesized netlist that the layout flow was given. The
   registers of the two are paired one to one, and the claim holds from any state, not only from a reset.
   This link needs no search, because layout keeps the registers (but for those whose outputs nothing
   reads) and only adds buffers, hold delay cells, tie cells and antenna diodes and resizes or copies gates.
#. Each part of the synthesized netlist is proved equal to the RTL of its own module, at the parameter
   values of its instance in the unit, with its inputs free and with the stages of its own synthesis. A part
   with the reset input is proved from a reset, and a part without one from any power-up state. The top of
   the synthesized netlist is then proved equal to the RTL of the unit with every part as a black box whose
   pins are compared, as those of an SRAM macro are, with the stages of the top's synthesis. A black box
   stands for one module at one set of parameter values, so this proof also checks that every instance has
   the parameters of its RTL instance.

Together these prove that the routed netlist of the unit, from a reset, computes what its RTL computes from
a reset. The top proof shows that the logic around the parts drives every output port and every part input
as the RTL does, given the same part outputs. Each part proof shows that a part answers the same inputs with
the same outputs at every cycle, whatever drives them. By induction over the cycles, every part input and
output, and every port, of the synthesized netlist is equal to that of the RTL, and the first link carries
this to the routed netlist. Neither kind of proof assumes anything of the other, because each takes what
lies outside it as free inputs.

The check fails if a part that the RTL instantiates is missing from the netlist, if a module is instantiated
with two sets of parameter values, or if the netlist holds a module that is neither the top nor a part. It
prints one result line for the layout link, each part and the top, and passes only if every one of them
passes. An undecided part, or one that runs out of its budget, fails the whole unit.

Every proof against the RTL must also have read its stages. The checker leaves out stages whose ports are
not those of the netlist, and then proves by search alone, and ``make eq`` fails such a run. Before each
part was synthesized on its own, both units were synthesized whole with their parts kept as modules, and
every part and top proof was given the stages of the whole unit, which name the unit's ports. The checker
left them out, so all of these proofs ran by search alone. That proved the ten parts of fb_dlane and four of
the five parts of fb_ctx, but fb_ctx_walk (22,477 cells, 1,657 registers) gave no answer within 1,800 s.
With stages of its own, the routed fb_ctx_walk was proved in 33 s, and every part and top proof of both units
read its stages. A proof of the routed fb_ctx_seq against its RTL given the stages of the fb_ctx top, as
before, now fails (``make eq UNIT=fb_ctx_seq NETLIST=build/eq/fb_ctx/part_fb_ctx_seq.v
STAGES=build/pnr/fb_ctx/stages/fb_ctx PARAMS=ADDR_W=32,LANES=8,MAX_BITS=16 EQ_RESET=rst_ni=0``, exit 1),
although its search alone found the part equal in 77 s.

The tables give the proofs of ``make eq UNIT=fb_ctx`` and ``make eq UNIT=fb_dlane`` on the routed netlists of
``make pnr``, all on the RTL of release 1.0 (commit b585307), with the default budget of 3,600 s a proof and two
parts proved at a time. The proof of fb_ctx took 148 s in all, and that of fb_dlane 1,713 s, of which fb_dlane_loop
took 1,672 s. In the later run of ``make eq-all`` on the same netlists, on a machine less loaded, they took 70 s
and 934 s (fb_dlane_loop 913 s). Cells and registers are those of the synthesized part, and the layout row counts
the routed netlist. The proof points of the layout link are the output ports and the register inputs, those of a
part its output bits, and those of the top its output ports and the input pins of the parts. The first table is
that of fb_ctx, the second that of fb_dlane.

=================  =======  =========  ==============  ============  ========  ==========
Proof                Cells  Registers  Start           Proof points  Time (s)  Result
=================  =======  =========  ==============  ============  ========  ==========
layout link        183,245     21,308  any state             64,284        23  equivalent
fb_ctxmem           76,456     17,542  reset                    471        92  equivalent
fb_ctx_walk         21,505      1,657  reset                    452        33  equivalent
fb_ctx_loop         15,437      1,220  reset                    169        47  equivalent
fb_run               8,419        330  reset                    177        24  equivalent
fb_ctx_seq           2,563        456  reset                    256        18  equivalent
top                    900        106  reset                  2,533         2  equivalent
=================  =======  =========  ==============  ============  ========  ==========

=================  =======  =========  ==============  ============  ========  ==========
Proof                Cells  Registers  Start           Proof points  Time (s)  Result
=================  =======  =========  ==============  ============  ========  ==========
layout link        271,279     23,712  any state             71,454        28  equivalent
fb_dlane_fwd        91,413     20,714  reset                    784        99  equivalent
fb_dlane_loop       72,154        731  reset                    214     1,672  equivalent
fb_dlane_fetch      24,898        727  reset                    178       171  equivalent
fb_dlane_above       4,339        529  reset                     76         6  equivalent
fb_dlane_rint        3,573        190  reset                     61         7  equivalent
fb_dlane_ctl         3,121        203  reset                    210         8  equivalent
fb_dlane_nbr         1,767        156  any state                152         7  equivalent
fb_dlane_seq         1,607        275  reset                    280         7  equivalent
fb_dlane_run         1,151         37  reset                     62         7  equivalent
fb_dlane_line          796        158  any state                187        36  equivalent
top                     92          0  reset                  3,026         2  equivalent
=================  =======  =========  ==============  ============  ========  ==========

The method was first run on fb_dlane on the RTL of commit 4c654ee, before the decoder loop of release 1.0, where
the same proofs, then without stages, took 1,236 s with a budget of 1,200 s each, the longest being fb_dlane_fetch
with 1,006 s. On the RTL of release 1.0, with the parts kept in place and without stages, they took about 470 s,
the longest being fb_dlane_fetch with 355 s and fb_dlane_rint with 134 s. With stages of their own, fb_dlane_rint
and fb_dlane_fetch took 7 s and 171 s, but fb_dlane_loop took 1,672 s of its budget of 3,600 s, where the part kept
in place had taken 92 s. Synthesized alone, fb_dlane_loop misses the clock on its estimate (see `Layout`_), and
synthesis then builds it for what is in reach rather than for the clock, which gives another netlist than the part
kept in place.

The reference of fb_ctx_walk, fb_ctx_seq, fb_dlane_ctl and fb_dlane_seq holds an unknown value, that of a case
statement when none of its arms matches, as the reference of the whole unit does. These proofs therefore let
the netlist put any value there, as for the units named above. The layout removed registers whose outputs no
logic of the unit reads: bit 17 of ``inverse_q`` in fb_ctx_seq, of ``update_inverse_q`` in fb_ctx_loop and of
``ri_inverse_q`` in fb_run, and ``maxval_o[7:0]`` of fb_dlane_line. The layout links pair every other register
and found no difference.

Two runs on changed copies of the synthesized fb_ctx netlist of the layout show that the part and top proofs
see a fault, each copy given to ``make eq UNIT=fb_ctx`` as both netlists. These are deliberate test changes,
made to copies and never to the product. In each copy one two-input NAND was made a NOR. In fb_ctx_walk, the
proof of the part found the difference at ``run_src_res_o[20]`` after 107 s, and in the logic of the top
around the parts, the proof of the top found it at ``lb_wr_mask_o[2]`` after 4 s. Both proofs ended with exit
1 (not equivalent), every other proof of the two runs passed, and both runs of ``make eq`` failed. Three
earlier runs on copies of the fb_dlane netlists of commit 4c654ee had each made a NAND a NOR in the
synthesized fb_dlane_run, in the top and in the routed netlist: the proof of the part found the difference at
``fill_o``, that of the top at the part input ``u_fetch.pair_two_i[3]``, and the layout link at the data input
of the register ``u_fetch.tail_o[1]``. All three failed with exit 1 (not equivalent).

``make eq-syn UNIT=fb_ctx`` runs the same synthesis by parts without the layout. On the RTL of release 1.0 its
netlist was proved by parts in 106 s (``make eq UNIT=fb_ctx NETLIST=N SYNTH=N STAGES=S`` with ``N`` and ``S`` the
netlist and stages of ``build/eqsyn/fb_ctx``) before fb_ctx was laid out.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make netsim`` simulates a synthesized netlist of ``fb_top`` with the PDK's cell models, without their
timing, and with the SRAM simulation models of ``dv/models``. It runs two checks:

* the reset check of ``dv/netlist``, which starts with every register unknown and ``rst_ni`` low, drives the
  handshake inputs low and the data inputs unknown, as peers in reset would, and releases the reset after eight
  cycles. It requires the twelve control outputs (``pready_o``, ``pslverr_o``, the AXI valids and readies,
  ``axi_wlast_o``, ``tx_tvalid_o``, ``tx_tlast_o``, ``rx_tready_o`` and ``irq_o``) to be low at every edge in the
  reset and at the first edge after it, as *Frogbit-LS interface specification*, section "Reset", holds them, and
  to be 0 or 1 at each of the 64 edges after the release, whatever their valid;
* the top-level tests of the build in ``dv/tests/run_tests.py``, with their expected packets and frames from the
  reference model (``random_42`` at LANES 1 and MAX_BITS 8, and the grayscale ``loopback_one_band`` and the color
  ``color_loopback_m2_overlay_b8`` at the default parameters). The testbench's ``fb_top`` is then a wrapper of
  ``dv/netlist`` around the netlist, which refuses a netlist of another build, LANES, MAX_BITS and COLOR alike.

The checkers that the testbench binds into the RTL's inner modules have nothing to bind to in a netlist, so they do
not run. The receive wait checker, which is bound to ``fb_top`` and sees only the block's ports, runs on the
netlist as on the RTL. Of the two records of such checkers that the testbench reads, the lengths that each lane
reports to rate control are taken from the packer's registers in the netlist, and the context stores are not
compared.

Both checks were first run on a reduced build, ``fb_top`` at LANES 1 and MAX_BITS 8, synthesized by ``make
netsim-syn`` with the script of ``make eq-syn`` and the block's constraints (302,390 cells, 51,847 registers), and
then on the netlist of ``make synth`` at the default parameters (2,486,981 cells and 398,034 registers, as in run D
of `Full design`_). Both netlists are from the RTL of commit cc62718, at the slow corner. The full-size checks were
run again on the netlist of run G (2,984,745 cells, 411,283 registers, commit 9631a2b), and both passed. Once the
last flags were formed from reset state, the reset check as described above passed on a reduced build of commit
f2a826a from ``make netsim-syn`` (343,076 cells, 52,881 registers), and so did ``random_42`` on the same netlist.
Both checks then passed on the netlist of run H (2,974,579 cells, 412,897 registers), whose RTL is that of release
1.0. On the color RTL both checks, with the color loopback added to the tests of the default build, passed on the
netlist of run K (3,560,736 cells, 477,914 registers, commit 07a976b), and then on that of run L (3,555,813 cells,
477,915 registers, commit 314c391), and on that of run P (3,550,567 cells, 478,139 registers, commit 32a6db3),
whose RTL is release 1.1's, each in one run of ``make netsim NETLIST=build/synth/fb_top.v``. On the run-P netlist
the reset check found the 12 control outputs idle at each of 9 edges in reset and known at each of 64 edges after
it. The same run passed on the netlist of run S (3,548,414 cells, 476,439 registers, commit 98d7482), and on that of
run T (3,553,819 cells, 477,485 registers), whose RTL is release 1.2's, with the same reset figures. The run on
the netlist of run T used the testbench of commit e509242, which a netlist build compiles. On the RTL of release
1.3 the reset check and both loopback tests passed on the netlist of run V (3,554,178 cells, 477,502 registers) in
2.5 minutes and 5.1 GB, and on that of run W (3,565,279 cells), each with the same reset figures, in one run of
``make netsim`` each. On the RTL of release 1.4 the run of ``make pnr`` on commit d1b52a1 passed the reset
check, with the same reset figures, and both loopback tests on the netlist of run AA (3,656,747 cells, 477,502
registers), after the layouts and proofs of every unit.

====================  =================================  ====================================================  ======
Build                 Check                              Target                                                Result
====================  =================================  ====================================================  ======
LANES 1, MAX_BITS 8   Reset from unknown state           ``make netsim-reset``                                 pass
LANES 1, MAX_BITS 8   Loopback test ``random_42``        ``make netsim-test``                                  pass
LANES 1, MAX_BITS 8   Register test ``reg_reset_l1_m8``  ``make netsim-test NETSIM_TEST=reg_reset_l1_m8``      pass
LANES 8, MAX_BITS 16  Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
LANES 8, MAX_BITS 16  Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
Run G                 Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
Run G                 Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
f2a826a, reduced      Reset from unknown state           ``make netsim-reset``                                 pass
f2a826a, reduced      Loopback test ``random_42``        ``make netsim-test``                                  pass
Run H, release 1.0    Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
Run H, release 1.0    Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
Run K, color RTL      Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
Run K, color RTL      Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
Run K, color RTL      Color loopback test                ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``color_loopback_m2_overlay_b8``
Run L, color RTL      Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
Run L, color RTL      Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
Run L, color RTL      Color loopback test                ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``color_loopback_m2_overlay_b8``
Run P, release 1.1    Reset from unknown state           ``make netsim-reset NETLIST=build/synth/fb_top.v``    pass
Run P, release 1.1    Loopback test                      ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``loopback_one_band``
Run P, release 1.1    Color loopback test                ``make netsim-test NETLIST=build/synth/fb_top.v``     pass
                      ``color_loopback_m2_overlay_b8``
====================  =================================  ====================================================  ======

The runs of the full netlist also set ``NETSIM_LANES=8 NETSIM_MAX_BITS=16``.

``random_42`` codes one 72 x 14 frame of 8-bit full-scale checkerboard at NEAR 0, through memory latencies of
45 to 199 cycles with read, write and stream stalls, and decodes it in loopback: its 14 packets (70 beats)
and its 1,008 decoded pixels equal the reference model's. ``reg_reset_l1_m8`` checks the reset value, access
type and writable bits of every register and the BUILD register. ``loopback_one_band`` codes a 64 x 16 frame
of the 10-bit phantom as one band with stalls on every port. Its 128 packets (512 beats, 62 of them sent
raw) and its 1,024 decoded pixels equal the model's. On the reduced build the reset check took 5 s and the
loopback test 43 s. On the full netlist they took 70 s (3.1 GB) and 225 s (4.3 GB).

``color_loopback_m2_overlay_b8`` codes a 64 x 16 frame of the 8-bit color overlay in three components under
the reversible color transform at NEAR 0, without stalls, and decodes it in loopback. Its 384 packets (1,531
beats, 94 of them sent raw) and the 1,024 decoded pixels of each of its three components equal the model's.
On the netlist of run K the whole of ``make netsim`` took 9.9 minutes and 5.0 GB: the reset check about
20 s, ``loopback_one_band`` with the build of the testbench about 4 minutes, and the color loopback about
5 minutes. On the netlist of run L it took 8.4 minutes and 4.8 GB.

Two runs on changed copies of the reduced netlist, made as deliberate test changes, show that both checks
can fail. With the reset of the ``tx_tvalid_o`` register tied off, the reset check failed, as
``tx_tvalid_o`` stayed unknown in the reset. With the data input of the register of ``tx_tdata_o[5]`` tied
low, ``random_42`` failed on the first packet that differed from the model. The reset check as it stands was
run once more on a copy of the reduced netlist of commit f2a826a in which the reset pin of the register of
``tx_tlast_o`` was tied inactive. It failed at the first edge in the reset, with ``tx_tlast_o`` unknown.

Not run
~~~~~~~

* A proof of a whole routed lane unit in one piece from the synthesis by parts, and a proof of the parts
  of the lane units kept in place with a budget above 1,800 s. The routed lane units were checked from a
  reset only.
* A proof of a part with an unknown value in its reference that says what the netlist puts there (fb_ctx_seq,
  fb_ctx_walk, fb_dlane_ctl and fb_dlane_seq let it put any value).
* An equivalence check of a whole-block netlist, reduced or full. The block is checked unit by unit.
* Simulation of a routed netlist, or of any netlist with its timing. Both netlist simulations run the
  synthesized netlists without delays.
* More than two top-level tests a build on a netlist, the bound checkers other than the receive wait checker,
  and the comparison of the context stores.
