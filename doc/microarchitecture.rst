Zander-CI microarchitecture
===========================

Zander-CI is built from eleven kinds of unit, joined in ``zci_top``. Every line
has one home slice, chosen by address bit 6, and each slice has its own
tracker, snoop filter, line buffer and memory interface. The ports, the arbiter,
the snoop engine, response return and the registers are shared by both slices.
All types and widths come from ``zci_pkg``.

.. code-block:: text

   ACE port 0..3  --+                       +-- slice 0: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 0
   ACE-Lite 4..7  --+-- zci_arb (requests,  |
                    |   write data moves) --+-- slice 1: zci_trk, zci_sf, zci_lbuf, zci_mem_if -- memory 1
                    +<-- zci_resp (completions, line buffer beat reads)
   zci_snp: AC/CR/CD of the ACE ports <--> trackers and line buffers of both slices
   zci_regs: APB, timeouts, enables, quota, syndrome log

Units
-----

============== =========================================================================
Cycle Stage
===== =========================================================================
1     port decode and slot; request register valid, arbiter grant
2     allocation register valid at the tracker; CAM compare, tracker allocated
3     lookup request valid at the filter, macro read
4..6  macro output, per-way compare and ECC, response valid at cycle 6
7     tracker decision; memory AR or snoop request valid at its unit
8     memory AR valid at the memory port; AC valid at the ACE port at cycle 9
8+L   first memory R beat at the memory port
9+L   beat written into the line buffer and pulsed to the tracker
10+L  completion to response return
11+L  completion at the port
12+L  line buffer beat read
13+L  data at the port, R registered
14+L  first R beat valid at the requesting port
===== =========================================================================
