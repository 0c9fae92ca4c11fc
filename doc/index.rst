Barito-DC
=========

Barito-DC is the main device of two redundant fieldbus rings, with four
gigabit GMII ports, distributed clocks, a cyclic scheduler, tag tracking,
double-buffered process images and an acyclic DMA.

.. toctree::
   :maxdepth: 2

   protocol
   architecture
   interface
   design_review
   known_issues
   verification_plan
   tag_protocol
   common
   timebase
   servo
   dc_engine
   sync_io
   mac
   ring
   image
   receive
   dma
   redundancy
   tracker
   top
   regs
   synthesis
   formal
