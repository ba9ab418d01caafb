Prato-HBMC
==========

Prato-HBMC is an HBM memory controller for the two pseudo-channels of one HBM channel. It has a 512-bit
AXI4 slave port, per-bank and all-bank refresh with bounded postponement, three frequency points with
shadowed timing tables, idle power-down and an APB register file. It ends at a decoded command and data
interface to the PHY.

The interface specification defines everything seen at the ports and registers. The microarchitecture notes
describe each unit as built, and the design review records the faults found in the plan and their fixes.

.. toctree::
   :maxdepth: 2

   interface
   microarch/fe
   microarch/sch
   microarch/btt
   microarch/ref
   microarch/rrp
   microarch/fpu
   microarch/regs
   microarch/lib
   implementation
   design_review
   verification_plan
   model
