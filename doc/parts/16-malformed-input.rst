16. Malformed and out-of-range input
====================================

The block checks every word it takes at its inputs. A malformed word is
accepted like any other word of its stream and then dropped without any
other effect. Fields that the kind of a word does not use are
not checked. Every counter named below is 16 bits, saturates at 65,535 and
is cleared by the host (section 5). Every increment sets the interrupt of
the same row.

The ranges below follow the size parameters of section 2.1. At the default
sizes the 9-bit allocation and 7-bit ONU fields cannot leave their ranges,
so those checks matter for reduced builds only.

16.1 Input checks
-----------------

Every malformed or out-of-range input is listed in the following table.
The checks of a word are made in the order of the rows, and the first that
fails decides the counter, so one word is counted once.

.. table:: Malformed and out-of-range input

   ================  ===========================================  =================  ===============================  ===========================
   Input             Condition                                    Action             Counter                          Interrupt
   ================  ===========================================  =================  ===============================  ===========================
   Report            Reserved bits 11:9 not zero                  Dropped            Malformed reports (port)         Malformed input (port)
   Report            ``alloc >= ALLOCS_PER_PORT``                 Dropped            Malformed reports (port)         Malformed input (port)
   Hint              Reserved bits 15:11 or 63:32 not zero        Dropped            Malformed hints                  Malformed hint
   Hint              ``port >= NUM_PORTS``                        Dropped            Malformed hints                  Malformed hint
   Hint              ``alloc >= ALLOCS_PER_PORT``                 Dropped            Malformed hints                  Malformed hint
   Burst event       Kind 0 or 7 to 15                            Dropped            Burst-event errors (port)        Malformed input (port)
   Burst event       ``onu >= ONUS_PER_PORT``                     Dropped            Burst-event errors (port)        Malformed input (port)
   Burst event       ``alloc >= ALLOCS_PER_PORT`` (``USAGE``)     Dropped            Burst-event errors (port)        Malformed input (port)
   ``USAGE``         Granted words 0, or used above granted       Dropped            Burst-event errors (port)        Malformed input (port)
   ``RANGING``       No ranging of that ONU in progress           Dropped            Burst-event errors (port)        Malformed input (port)
   Supervisor event  Stale tag (section 15.4)                     Dropped            Burst-event errors (port)        Malformed input (port)
   ``LOSS``          Matches no expected burst (section 15.3)     Dropped            Burst-event errors (port)        Malformed input (port)
   Frame sync        Pulse not in place (section 4.2)             Ignored            Sync errors (port)               Sync error (port)
   Frame sync        Port disabled                                Ignored            None                             None
   APB access        Any error of section 5                       PSLVERR            As section 5                     As section 5
   ================  ===========================================  =================  ===============================  ===========================

A ``RANGING`` result above ``eqd_max`` is not malformed. It fails the
ranging (section 13.4). An ``END`` that closes no burst and an
``IDLE_ENERGY`` event are rogue events (section 15.3), not errors.

16.2 Input that is well formed but has no use
---------------------------------------------

Some words are well formed but refer to state that does not take them.
They are dropped without being counted, as given in the following table.

.. table:: Inputs dropped without count

   ========================================================  =========
   Input                                                     Section
   ========================================================  =========
   Supervisor events of a port that is disabled or out of    4.4, 15.4
   sync, or of a frame without a governing list
   ``USAGE`` for a disabled or reporting allocation          12.1
   Events inside an open discovery window                    15.3
   ========================================================  =========

Reports and hints that name a disabled allocation, or a hint for an
allocation without a latency-critical window, are handled in section 7.

Configuration that is out of range (a window outside the frame, a cutoff
after the deadline, a missing profile) is never seen by the datapath,
because the commit rejects it (section 6). A host write of an equalization
delay above the port's ``eqd_max`` is refused as given in section 5.
