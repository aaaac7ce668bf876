2. Conventions
==============

2.1 Sizes
---------

The sizes below are parameters of ``gdb_pkg``. Every unit is written for
any value of them, and a reduced build with two ports and eight allocations
per port is used for formal proofs. Field widths at the ports and in the
tables do not change with the parameters.

.. table:: Size parameters

   =====================  ========  ==================================================
   Parameter              Default   Meaning
   =====================  ========  ==================================================
   ``NUM_PORTS``          4         PON ports
   ``FRAME_WORDS``        38,880    Words in one upstream frame
   ``ALLOCS_PER_PORT``    512       Allocations per port (2,048 in all)
   ``ONUS_PER_PORT``      128       ONUs per port (512 in all)
   ``GRANTS_PER_LIST``    256       Entries in one port's grant list
   ``PROFILES_PER_PORT``  4         Burst profiles per port
   ``WINDOWS_PER_PORT``   64        Fixed and latency-critical windows per port
   =====================  ========  ==================================================

2.2 Names and numbers
---------------------

An allocation is named by its port and a 9-bit index, and an ONU by its
port and a 7-bit index. Every stream word carries the index within the
port. A frame of port p is numbered by the port's 16-bit superframe count
(section 4), and the frame tag is the low four bits of that count. A tag f
is earlier than a tag g when ``(g - f) mod 16`` lies in 1 to 7.

Positions on the receive timeline run from 0 to ``FRAME_WORDS - 1``. Word
counts are unsigned. Where a rule says ``ceil`` or ``floor`` it is exact
integer arithmetic. Reserved fields must be written as zero and read as
zero.

2.3 Clock and reset
-------------------

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. The effect of reset, and the initialization sweep that
follows it, are given in section 17.
