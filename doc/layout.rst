==========================
Sanderling-RC Unit Layouts
==========================

1. Layout Flow
==============

The synthesized block has 299,127 cells and 40 SRAM macros (``make synth``),
which is more than one layout run of the OpenROAD flow can take here, so
``make pnr`` takes the block through the stock flow unit by unit. Every unit
runs from one configuration (``syn/pnr/config.mk``, which includes the
synthesis configuration) and the synthesis constraints (``syn/snd_rc.sdc``).
These give an 80 MHz clock, separate minimum and maximum delays on every
input and output, and the slow (1.08 V, 125 C) and fast (1.32 V, -40 C,
with the SRAM macros at -55 C) corners. A logic port gets 4.0 ns of maximum delay and 0.5 ns of minimum
delay. Every data input is driven by an ``sg13g2_buf_4`` cell and every
output drives a load of 10 fF, so the transition and capacitance of every
port are checked and the cells at the ports are sized for them. The clock
input is ideal until clock tree synthesis. An input wired straight to a flop of its source, or through one gate,
gets a maximum input delay of 1.5 ns, the delay of a register output and a
wire across the die. These register inputs are listed per unit in the
configuration. They are the configuration fields and timer tick of the
register file, the retired-write count of the posted-write path, the flush
of the containment unit, and the request and completion headers of the
receive checker. The make variable ``UNIT`` selects one unit. Without it,
every unit runs in the order of the table of section 3, and ``syn/pnr_check.py`` checks the
reports.

Each run takes its unit through synthesis, floorplan, placement, clock tree
synthesis, global and detailed routing and the final report, with the
flow's own timing repair after placement, after the clock tree and after
global routing. The repair settings are given in the following table.

==============================  ===========================================
Setting                         Value
==============================  ===========================================
Setup margin                    0.3 ns
Hold margin                     0.2 ns
Extra hold margin, macro pins   0.2 ns, 0.4 ns in rx (units with SRAM
                                macros)
Buffers the repair may insert   as many as the unit has instances
Global routing capacity held    Metal2 50 %, Metal3 35 %, Metal4 and
                                Metal5 20 %
==============================  ===========================================

Setup is repaired to 0.3 ns above zero, because the slack after global
routing came out up to 0.3 ns below the estimate after placement. The routed
hold slack at the macro data pins came out up to 0.34 ns below the estimate
after global routing, so the repair raises the hold uncertainty at the macro
clock pins by 0.2 ns and restores it afterwards (``syn/pnr/repair.tcl``).
Every other endpoint keeps the 0.2 ns margin, so the delay cells in front of
the flops stay as short as the constraints allow. The repair may insert as
many buffers as the unit has instances, because every SRAM input pin carries
the macro's hold requirement. Global routing keeps part of Metal2 and Metal3
free for the pin access of the standard cells (``syn/pnr/fastroute.tcl``),
so the long nets move up to Metal4 and Metal5. With the platform's 5 % on
every layer, the routes stayed almost entirely on Metal2 and Metal3 and
detailed routing began with up to 27,600 spacing violations and shorts.

Units with interface ports run inside a wrapper under ``syn/pnr/`` that
instantiates the interfaces and the unit and brings every interface signal
out as a flat port. The host address decoder holds the request fields in its
own flops, so only its configuration ports reach its outputs without a flop.

A unit passes when ``syn/pnr_check.py`` finds every report and section it
reads, parses every line of them, and finds no unrouted net, no router DRC
violation and no negative setup or hold slack at either corner. The route
log must end with the same violation count as the DRC report.

The worst setup slack in ns of the paths that enter and leave each unit
through its ports, taken over both instances of a per-port unit, is given in
the following table as ``make synth`` measured it at the slow corner on the
whole block before placement.

===========  ==========  ===========
Unit         Slack in    Slack out
===========  ==========  ===========
host_np      4.033       4.033
host_resp    2.251       2.251
dma_rd       5.716       5.716
dma_post     4.151       3.813
host_decode  3.905       3.743
dma_cplgen   3.542       3.542
cont         5.457       3.548
host_wq      4.889       4.033
regs         3.748       3.620
dma_wr       5.341       5.341
rx           4.151       4.151
dma_cplout   3.640       4.810
host_rd      4.194       4.194
sched        3.149       4.810
host_wr      4.751       4.282
tracker      3.548       2.251
dma_rdq      3.542       3.542
===========  ==========  ===========

Every unit boundary keeps at least 2.2 ns of the 12.5 ns cycle for the wires
and the clock tree of the layout. The smallest margin, 2.251 ns, is on the
path from the completion ring of the tracker through the response unit of
the host bridge to ``s_axi_rdata``. That path has no flop by design, because
the last-beat-to-RLAST target needs the ring data at the host port in the
cycle after the read (Sanderling-RC Interface Specification, section 13).
The posted buffer of rx and the staging RAM of dma_rd register their read
data before it leaves their units.

2. Floorplan
============

A unit without macros gets a square die. Its core is sized for 40 %
utilization of the synthesized cell area, unless that leaves less than
2.4 um of die edge per pin, in which case the die is sized by the pin count.
Pins are placed on all four edges with at least three routing tracks between
them. The register file and the containment unit are sized by their pins.

A unit with macros gets a floorplan from its macro count. The macros sit in
two rows along the top and bottom of the core, the top row with its pin edge
down and the bottom row mirrored, so that every pin edge faces the
standard-cell band between the rows. The band height is given per unit in
the configuration. The pins of such a unit are placed on the left and right
edges beside the band only, because only Metal5 crosses a macro and the
channels beside the macro rows are too narrow for the pin nets.

The floorplan values are given in the following table.

=========================  ==========================================
Item                       Value
=========================  ==========================================
Core to die edge           20 um
Die edge per pin           2.4 um or more
Macro halo                 20 um
Macro to core edge         10 um
Gap between macro columns  20 um
Power ring                 TopMetal1 and TopMetal2, 5 um
Core stripes               TopMetal1 and TopMetal2, 2.2 um at 75.6 um
Macro stripes              Metal5, 2.2 um at 15 um
=========================  ==========================================

Each macro has its own power grid. Its supply pins (``VDD!``, ``VDDARRAY!``
and ``VSS!``) are vertical Metal4 straps, which horizontal Metal5 stripes
cross and join to the TopMetal1 stripes of the core grid. ``VDD!`` and
``VDDARRAY!`` both connect to the core supply.

3. Units
========

Every unit that is laid out is below 40,000 cells, so each runs whole at
its full parameters and none runs at reduced sizes. The host bridge (about
76,000 cells) and the upstream DMA bridge (about 101,000 cells) are past that
limit and run as their sub-units, each with its own ports as the layout
boundary. The glue logic of these two bridges (the port arbiters, response
multiplexers and FIFOs in the bridge modules themselves) is not laid out
alone.

The units are given in the following table. The cell counts are those of
the unit's instance in the whole block after ``make synth``, summed over its
sub-modules.

===========  ===============  ========  ======  ===========
Unit         Module           Run as    Cells   SRAM macros
===========  ===============  ========  ======  ===========
host_np      snd_host_np      sub-unit  1,293   none
host_resp    snd_host_resp    sub-unit  1,447   none
dma_rd       snd_dma_rd       sub-unit  1,505   8 of 512x32
dma_post     snd_dma_post     sub-unit  2,418   none
host_decode  snd_host_decode  sub-unit  3,273   none
dma_cplgen   snd_dma_cplgen   sub-unit  3,420   none
cont         snd_containment  whole     3,716   none
host_wq      snd_host_wq      sub-unit  4,611   none
regs         snd_regs         whole     6,277   none
dma_wr       snd_dma_wr       sub-unit  9,433   none
rx           snd_rx_check     whole     12,124  8 of 64x32
dma_cplout   snd_dma_cplout   sub-unit  13,355  none
host_rd      snd_host_rd      sub-unit  16,784  none
sched        snd_ds_sched     whole     21,149  4 of 64x32
host_wr      snd_host_wr      sub-unit  20,922  none
tracker      snd_cpl_tracker  whole     22,752  4 of 256x32
dma_rdq      snd_dma_rdq      sub-unit  26,872  none
===========  ===============  ========  ======  ===========

The per-port units rx, sched and tracker run with ``PORT`` set to 0, and
their port 1 instances differ only in that parameter. The per-port DMA and
host sub-units have no port parameter, so one run stands for both of their
instances.

4. Results
==========

The results were measured by ``make pnr`` with two cores per run (three for
rx), eight to ten runs side by side on eight cores, and read by
``syn/pnr_check.py``. Every unit ran at its full size with the configuration
and constraints of section 1, and none ran at reduced parameters. Cells are
the placed standard cells without fill and decap cells, including the
buffers that the timing repair inserted. Utilization is the cell and macro
area over the core area. Slack is the worst slack in ns, and runtime is the
sum of the flow's stage times. The attempt counts every run of the unit
that reached a result or was stopped for a timing or routing reason. The
latest finished run of each unit is given in the following table.

===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======
Unit         Attempt  Cells   Macros  Core   Util  Setup  Hold    Setup  Hold    DRC  Unrouted  Result  Runtime
                                      (mm2)  (%)   slow   slow    fast   fast                           (min)
===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======
host_np      3        2,330   0       0.172  16.5  1.952  0.322   3.345  0.186   0    0         pass    25.8
host_resp    2        2,312   0       0.065  53.9  2.129  0.263   3.422  0.195   0    0         pass    79.0
dma_rd       5        7,206   8       2.410  54.3  1.552  0.480   3.116  0.197   0    0         pass    40.4
dma_post     2        3,622   0       0.115  53.1  0.720  0.259   2.850  0.185   0    0         pass    104.7
host_decode  3        3,889   0       0.163  24.0  1.830  0.456   4.814  0.207   0    0         pass    133.0
dma_cplgen   2        4,669   0       0.221  32.0  0.716  0.306   2.820  0.177   0    0         pass    134.2
cont         4        9,023   0       2.036  5.0   1.647  0.644   5.645  0.205   0    0         pass    108.5
host_wq      3        7,765   0       0.294  53.3  1.944  0.297   3.342  0.162   0    0         pass    91.9
regs         2        9,510   0       0.382  37.4  1.281  0.345   3.101  0.178   0    0         pass    170.5
dma_wr       2        14,049  0       0.450  50.7  1.883  0.280   3.293  0.166   0    0         pass    197.8
rx           5        22,994  8       3.082  27.5  0.627  0.145   2.739  0.078   0    0         pass    211.1
dma_cplout   2        22,479  0       0.856  53.7  1.878  0.589   3.295  0.179   0    0         pass    138.5
host_rd      4        22,896  0       0.765  50.7  0.746  0.520   2.871  0.181   0    0         pass    271.0
sched        3        36,613  4       1.394  66.2  1.115  0.343   2.975  0.174   0    0         pass    198.8
host_wr      3        35,181  0       1.317  51.8  0.975  0.584   2.925  0.183   0    0         pass    200.3
tracker      3        30,729  4       1.344  64.1  0.463  0.396   5.617  0.173   0    0         pass    238.2
dma_rdq      4        32,230  0       1.256  47.8  0.705  0.520   3.211  0.155   0    0         pass    247.9
===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======

The runs of cont (attempt 4), host_wq (attempt 3), dma_rdq (attempt 4),
host_rd (attempt 4) and rx (attempt 5) used the RTL of this revision. The
RTL of host_np, host_resp, dma_rd, dma_post, host_decode, dma_cplgen, regs,
dma_wr and dma_cplout has not changed since their runs on commit 7f02cc2, which used the same configuration, so those runs stand for
this revision. That commit's shipped RTL differs in these units only in the
width expression of the completion beat count, which evaluates to the same
5 bits, and in a package constant that they do not use. Attempt 2 of
host_np and 4 of dma_rd had
passed on the same RTL and configuration, and their reports were lost in a
restart of the machine, so both units were laid out again with the same
cell counts and slacks. Attempt 3 of rx met setup and routed with no
violation, and missed hold by 0.033 ns at the slow corner and 0.002 ns at
the fast corner at a write data pin of a posted-buffer macro, driven by a
flop of the receive pipeline with no logic between. Attempt 4 raised the
hold margin at the macro pins of rx from 0.2 ns to 0.4 ns and passed with
0.212 ns of hold slack at the slow corner, and attempt 5 passed with the
same configuration on the RTL of this revision.

The RTL of tracker, host_wr and sched changed for findings DR-31
to DR-40 of the Sanderling-RC Design Review, so their rows above are of the
earlier RTL.
Their runs on this revision's RTL were in detailed routing when this
revision was committed, and no result of them is given here.

The earlier runs of each unit are given in the following table, with the
worst setup slack in ns from ``syn/pnr_check.py`` for a finished run, or
from the flow's own report at the last stage that wrote one for a stopped
run, after clock tree synthesis (CTS) or after global routing (GRT).

===========  =======  ======================================================================  =====  ===========
Unit         Attempt  End of the run                                                          Stage  Setup slack
===========  =======  ======================================================================  =====  ===========
host_np      1        pass, earlier repair settings                                           final  +1.906
host_np      2        pass, same RTL and configuration, report lost in a machine restart      final  +1.952
host_resp    1        pass, earlier repair settings                                           final  +1.998
dma_rd       1        global routing failed on congestion (GRT-0232)                          CTS    -0.39
dma_rd       2        fail, hold -0.142 ns at two SRAM data pins after detailed routing       final  +0.062
dma_rd       3        pass, 0.4 ns hold margin, RTL before the staging read register          final  +0.098
dma_rd       4        pass, same RTL and configuration, report lost in a machine restart      final  +1.552
dma_post     1        pass, earlier repair settings, RTL before the posted read register      final  +0.524
host_decode  1        stopped in detailed routing, RTL before the request registers           GRT    -2.15
host_decode  2        pass, earlier repair settings                                           final  +1.474
dma_cplgen   1        pass, earlier repair settings, RTL before the staging read register     final  +0.716
cont         1        stopped in detailed routing, no time left                               GRT    +1.18
cont         2        pass, earlier repair settings                                           final  +1.408
cont         3        pass, RTL before the log code fix                                       final  +1.834
host_wq      1        pass, earlier repair settings                                           final  +1.459
host_wq      2        pass, RTL before the contained-write fix                                final  +1.483
regs         1        pass, earlier repair settings                                           final  +1.290
dma_wr       1        pass, earlier repair settings, RTL before the posted read register      final  +2.010
rx           1        stopped in detailed routing after the setup miss at global routing      GRT    -0.64
rx           2        stopped in antenna repair at 0 violations, before the read register      GRT    +0.00
rx           3        fail, hold -0.033 ns at a posted-buffer SRAM data pin                   final  +0.716
rx           4        pass, 0.4 ns hold margin, RTL before the receive credit fix             final  +0.670
dma_cplout   1        pass, earlier repair settings, 16-beat completion queue                 final  +1.126
host_rd      1        stopped in detailed routing, RTL before the entry copies                GRT    -0.63
host_rd      2        stopped in detailed routing, no time left                               GRT    +0.32
host_rd      3        pass, RTL before the owed-cap and burst-pair fixes                      final  +1.127
sched        1        stopped in detailed routing, RTL before the early grant                 GRT    -1.12
sched        2        stopped in detailed routing, no time left                               GRT    -0.13
host_wr      1        stopped in global routing for the register-input delays                 CTS    +0.14
host_wr      2        stopped after 200 minutes in detailed routing                           GRT    +0.07
tracker      1        stopped in global routing for the register-input delays                 CTS    -0.08
tracker      2        stopped in detailed routing, no time left                               GRT    -0.17
dma_rdq      1        stopped in global routing for the register-input delays                 CTS    -0.75
dma_rdq      2        stopped after 200 minutes in detailed routing                           GRT    -0.92
dma_rdq      3        pass, RTL before the end-address fix                                    final  +0.876
===========  =======  ======================================================================  =====  ===========

The earlier repair settings had no setup margin, the platform's global
routing capacity, and a hold margin of 0.4 ns at every endpoint of a unit
with macros. The passing runs of dma_post, regs, dma_cplout, host_np,
host_resp and cont among them, and attempt 2 of dma_rd, also timed the
register inputs of section 1 with the 4.0 ns of a logic port. A set of runs of twelve units on an earlier commit
was stopped by a restart of the machine, most of them in detailed routing or
in the final report, and is not counted. An rx run that was stopped in
placement to free the machine is not counted either.

Attempt 2 of dma_rd placed the pins beside the cell band only and raised the
band from 200 um to 400 um, after attempt 1 failed global routing on
congestion near the right edge of the band. Attempt 3 repaired hold with a
0.4 ns margin and passed, after attempt 2 had met the 0.2 ns margin at
global routing and then lost 0.34 ns at two SRAM data pins in detailed
routing. The extra hold margin at the macro pins of section 1 comes from
that run.

Attempt 1 of rx, with a 600 um band, gave 1,917 pins 2,504 slots on the two
band edges. Global routing then detoured the output nets around the
congested pin edges (``post_rd_data[249]`` ran about 1.6 mm for a pin 170 um
from its driver), and setup missed by 0.64 ns. Attempt 2 raised the band to
900 um, which gives 3,754 slots. In attempt 2, ``post_rd_data`` still came
from the macros through one multiplexer and set the setup margin of the
unit. Its read data is now registered in the unit.

In attempt 3 of sched and tracker, with the extra hold margin at the macro
pins only, the hold repair after clock tree synthesis inserted 7,216 and
3,721 buffers, against 13,393 and 5,773 in attempt 2. The worst setup slack
after global routing rose from -0.13 ns to +0.22 ns in sched and from
-0.17 ns to +0.30 ns in tracker, where the completion headers now have the
delay of a register input. In attempt 3 of dma_rdq, the NP request header is
a register input, and the worst setup slack after global routing rose from
-0.92 ns to +0.26 ns.

Detailed routing took most of each run. With the per-layer capacity of
section 1, the first iteration in host_rd ended with 9,568 violations
instead of 14,534 in attempt 2 (1,701 Metal2 shorts instead of 4,316) and
took 22 minutes instead of 37. In sched, rx and tracker, the last
two violations were Metal3 spacing between the clock input pin and a
neighbouring pin at the die edge, which the router resolved after several
more iterations.

5. Known Issues
===============

The following misses and limits remain.

* tracker, host_wr and sched have no finished layout of this revision's
  RTL (section 4).
* The completion ring of the tracker drives ``s_axi_rdata`` through the
  response unit of the host bridge with no flop, by design (section 1). Its
  two halves are laid out in the tracker and host_resp runs, each against
  the 4.0 ns delay of a logic port, and the path as a whole is timed only
  before placement (+2.344 ns at the slow corner).
* Every port of a unit is timed against the ideal clock edge while its flops
  sit behind 0.9 to 1.6 ns of clock tree, so an output loses that latency
  from its budget and an input needs about 1 ns of hold delay. The port
  slack of section 1 shows the margin that the whole block leaves at each
  unit boundary before placement.
