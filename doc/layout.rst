=====================================
Sanderling-RC Unit Layouts
=====================================

1. Layout Flow
==============

The synthesized block has about 272,000 cells and 40 SRAM macros, which is
more than one layout run of the OpenROAD flow can take here, so ``make pnr``
takes the block through the stock flow unit by unit. Every unit runs from
one configuration (``syn/pnr/config.mk``, which includes the synthesis
configuration) and the synthesis constraints (``syn/snd_rc.sdc``): an 80 MHz
clock, separate minimum and maximum delays on every input and output, and
the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners with a hold margin
of 0.2 ns. The make variable ``UNIT`` selects one unit. Without it, every
unit runs, smallest first, and ``syn/pnr_check.py`` checks the reports.

Each run takes its unit through synthesis, floorplan, placement, clock tree
synthesis, global and detailed routing and the final report, with the
flow's own timing repair after placement, after the clock tree and after
global routing. The repair may insert as many buffers as the unit has
instances, because every SRAM input pin carries the macro's hold
requirement.

Units with interface ports run inside a wrapper under ``syn/pnr/`` that
instantiates the interfaces and the unit and brings every interface signal
out as a flat port. The host address decoder has no clock, so its ports are
timed against a virtual clock of the same period.

2. Floorplan
============

A unit without macros is sized for 40 % core utilization. A unit with
macros gets a floorplan from its macro count: the macros sit in two rows
along the top and bottom of the core, the top row with its pin edge down
and the bottom row mirrored, so that every pin edge faces the standard-cell
band between the rows. The band height is given per unit in the
configuration. The pins of such a unit are placed on the left and right
edges only, because only Metal5 crosses a macro.

The floorplan values are given in the following table.

=========================  =============================
Item                       Value
=========================  =============================
Core to die edge           20 um
Macro halo                 20 um
Macro to core edge         10 um
Gap between macro columns  20 um
Power ring                 TopMetal1 and TopMetal2, 5 um
Core stripes               TopMetal1 and TopMetal2, 2.2 um at 75.6 um
Macro stripes              Metal5, 2.2 um at 15 um
=========================  =============================

Each macro has its own power grid. Its supply pins (``VDD!``, ``VDDARRAY!``
and ``VSS!``) are vertical Metal4 straps, which horizontal Metal5 stripes
cross and join to the TopMetal1 stripes of the core grid. ``VDD!`` and
``VDDARRAY!`` both connect to the core supply.

3. Units
========

The units and the way each ran are given in the following table. Cell
counts are taken after synthesis. A sub-unit is a module of the unit run
with its own ports as the layout boundary. The glue logic of the two split
units (the port arbiters, decoders and FIFOs in the bridge modules
themselves) is not laid out alone.

RESULTS_TABLE

4. Results
==========

RESULTS_FIGURES

5. Known Limits
===============

LIMITS
