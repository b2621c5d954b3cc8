Frogbit-LS implementation
=========================

The block is synthesized for IHP SG13G2 at the slow corner (1.08 V, 125 C) against the timing constraints in
``syn/fb.sdc``. These give one clock of 12.5 ns (80 MHz) with 0.3 ns of uncertainty, a maximum delay of
2.5 ns and a minimum delay of 0.5 ns outside every port, and no other exception than the reset described
below. Standard cells come from the kit's slow-corner library. The SRAM macros are read from their own
slow-corner Liberty files and stay black boxes, and their simulation models in ``dv/models`` are never read by
synthesis. The technology and cell LEF files give the wire estimate.

Every figure below was measured by one of two make targets. The tools that run them, and their versions, are
listed in ``tools/README.rst``.

=============================  ===========================================  ==================================
Target                         Design                                       Results
=============================  ===========================================  ==================================
``make synth``                 ``fb_top`` from ``rtl/fb_rtl.f`` at its      ``build/synth``: netlist, log,
                               default parameters (LANES 8, MAX_BITS 16)    ``summary.txt``, ``paths.txt``
``make syn-unit UNIT=name``    one module and everything below it, with     ``build/syn/name``: netlist, log
                               the same constraints and libraries
=============================  ===========================================  ==================================

``make synth`` fails when the clock is missed, so it passes only once the whole design meets timing.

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

Full design
-----------

``make synth`` reads the whole design at its default parameters in one run.

=====================================  ===================================================
Figure                                 Value
=====================================  ===================================================
Cells                                  2,336,635
Registers                              397,890
Area, cells and macros                 53.08 mm\ :sup:`2`
SRAM macros                            128 x 2P_256x32 (12.32 mm\ :sup:`2`), 64 x 2P_64x32 (3.37 mm\ :sup:`2`)
Slack, estimate of the layout          -3.50 ns
Worst slack, ideal clocks, unrepaired  -7.93 ns
Run time                               11 minutes, 23 minutes of processor time, 7.4 GB of memory
=====================================  ===================================================

These figures come from the last run of ``make synth``, on the RTL as it stood after the encoder loop's
merged run symbol was added and before the last change to the write DMA. An earlier run, before that loop
change, missed by 2.91 ns on the same path.

The clock is missed, so the block does not yet meet its timing requirement. The worst paths are listed under
`Worst paths`_.

Most registers are the context stores. Every lane keeps its 9 banks of 41 contexts in flip-flops, and every
decoder lane keeps k beside them in a second store of the same shape. The loop reads a whole row of 9
candidates in one cycle, and each bank is below the 4,096 bits at which the RAM wrapper maps an array to a
macro.

Units
-----

Each unit was synthesized alone by ``make syn-unit UNIT=name``. The cell counts and areas are from the first
run of every unit. The slacks of fb_ctx, fb_dlane and fb_wdma are from their last change, run with the same
command line; the cell counts and areas of those three rows were not measured again. ``fb_dlane`` is one decoder lane's loop unit,
``fb_enc_lane`` and ``fb_dec_lane`` are one whole lane each. Ports of a unit carry the 2.5 ns delays of the
block's own ports, so a path that enters or leaves a unit is timed more strictly than it is inside the block.

===========  =======  ===================  ===========================  ==========
Unit           Cells  Area (mm\ :sup:`2`)  SRAM macros                  Slack (ns)
===========  =======  ===================  ===========================  ==========
fb_csr         5,301                0.096  none                               0.48
fb_rdma        5,899                0.095  none                               0.07
fb_linebuf    10,661                0.983  4 x 2P_256x32, 8 x 2P_64x32        0.45
fb_ctx       111,734                1.780  none                               0.04
fb_genc        2,710                0.042  none                               0.25
fb_pack       12,149                0.567  4 x 2P_256x32                      0.01
fb_rate        3,568                0.044  none                               1.25
fb_txmux       1,152                0.017  none                               3.89
fb_rxparse    19,789                3.402  32 x 2P_256x32                     0.49
fb_dlane     134,123                2.149  none                               0.01
fb_wdma       18,932                0.301  none                               0.60
fb_enc_lane  141,476                3.420  8 x 2P_256x32, 8 x 2P_64x32        0.02
fb_dec_lane  138,536                2.623  4 x 2P_256x32                      0.02
===========  =======  ===================  ===========================  ==========

Worst paths
-----------

Paths of the full design
~~~~~~~~~~~~~~~~~~~~~~~~

In ``make synth`` the latest path by the estimate runs in the loop unit of an encoder lane, from the line's
NEAR register (``g_enc[1].u_enc_lane.u_ctx.near_q``) to the Ra register's residue (``u_ctx.u_loop.ra_res_q``),
at -3.50 ns. It is the loop of *Frogbit-LS design*, section "Loop unit": q3 and the MED case from
Ra, the residue of the prediction modulo 2 NEAR + 1, bias correction and clamping, then the reconstruction
from the residue difference. NEAR is the modulus of every modular step, so each step waits for it, and its
register drives every residue unit of the lane through a buffer tree of about half a nanosecond. The path is 111 cells
deep. ``fb_enc_lane`` alone meets the clock, with the shorter wires of a smaller area.

The next group, from ``lines_ready_i`` to the beat address of ``fb_rdma`` (-1.52 ns), is a result of the
missed clock (see `Timing figures`_). The same logic meets alone.

With ideal clocks and before repair the worst endpoint is the beat address of ``fb_rdma`` (-7.32 ns),
followed by the registered window of the decoder's bit fetch (``u_dlane.u_fetch.tail_o``, -7.16 ns).

Paths of the units
~~~~~~~~~~~~~~~~~~

Every unit and both lanes meet the clock alone. The paths under 0.3 ns of slack are these.

===========  =================================  =========================  ========================================================  =====
Unit         From                               To                         Logic                                                     Slack
===========  =================================  =========================  ========================================================  =====
fb_dlane     ``ra_q``                           ``u_fwd.pend_k_q``         q3 from Ra, candidate select, k of the updated context    0.00
fb_dec_lane  ``u_dlane.u_fwd.written_row_q``    ``u_dlane.ra_q``           forwarding compare, candidate select, reconstruction      0.02
fb_ctx       ``near_q``                         ``u_loop.p1_rc_res_q``     residue of Rc modulo 2 NEAR + 1                           0.02
fb_enc_lane  ``u_ctx.near_q``                   ``u_ctx.maxval_res_q``     residue of MAXVAL modulo 2 NEAR + 1                       0.02
fb_pack      ``genc_tok_len_i`` (port)          ``coded_acc_q``            token shifted into the accumulator                        0.01
fb_wdma      ``u_pack.lane_q``                  ``u_pack.u_beats`` store   lane select, shift into the beat store                    0.01
fb_rdma      ``u_burst.left_q``                 ``u_burst.beat_q``         lane pick, burst length, address add                      0.07
fb_genc      ``pack_tok_ready_i`` (port)        ``map_payload_q``          enable of the output stage                                0.25
===========  =================================  =========================  ========================================================  =====

The two loops are the paths that limit the clock. The others are a shift, an add or a select, well short of
the period, and sit near zero because synthesis spends the spare time on area (see `Timing figures`_).

Timing exceptions
-----------------

The constraints hold one exception. Paths from ``rst_ni`` are false paths, because the reset is asynchronous
at every register and is released through ``fb_rst_sync``. No multicycle path is declared.

Not run
-------

The following were not run, and no figure of this document comes from them:

* place and route, and timing after it;
* the fast corner, hold timing and power;
* equivalence of a netlist with the RTL;
* simulation of a netlist;
* synthesis of any build other than LANES 8 and MAX_BITS 16.
