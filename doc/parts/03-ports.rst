3. Ports and stream words
=========================

3.1 Port list
-------------

The ports of ``gdb_top`` are listed below. Per-port signals are packed
arrays indexed by the port number, with ``P`` for ``NUM_PORTS``.

.. table:: Top-level ports

   =========================  =====  ================  ============================================
   Port                       Dir    Width             Function
   =========================  =====  ================  ============================================
   ``i_clk``                  in     1                 Clock, 311.04 MHz
   ``i_rst_n``                in     1                 Synchronous reset, active low
   ``i_psel``                 in     1                 APB4 select
   ``i_penable``              in     1                 APB4 enable
   ``i_pwrite``               in     1                 APB4 write
   ``i_paddr``                in     20                APB4 byte address
   ``i_pwdata``               in     32                APB4 write data
   ``i_pstrb``                in     4                 APB4 write strobes
   ``i_pprot``                in     3                 APB4 protection
   ``o_prdata``               out    32                APB4 read data
   ``o_pready``               out    1                 APB4 ready
   ``o_pslverr``              out    1                 APB4 error
   ``o_irq``                  out    1                 Interrupt, level, active high
   ``i_frame_sync``           in     [P-1:0]           Framer pulse at word 0 of the upstream frame
   ``i_report_valid``         in     [P-1:0]           Report stream valid
   ``o_report_ready``         out    [P-1:0]           Report stream ready
   ``i_report_data``          in     [P-1:0][39:0]     Report word (section 3.3)
   ``i_burst_event_valid``    in     [P-1:0]           Burst-event stream valid
   ``o_burst_event_ready``    out    [P-1:0]           Burst-event stream ready
   ``i_burst_event_data``     in     [P-1:0][63:0]     Burst-event word (section 3.5)
   ``o_grant_valid``          out    [P-1:0]           Grant stream valid
   ``i_grant_ready``          in     [P-1:0]           Grant stream ready
   ``o_grant_data``           out    [P-1:0][63:0]     Grant word (section 3.6)
   ``o_grant_last``           out    [P-1:0]           Last entry of a list
   ``o_grant_fallback``       out    [P-1:0]           The list being streamed is a fallback list
   ``i_hint_valid``           in     1                 Hint stream valid
   ``o_hint_ready``           out    1                 Hint stream ready
   ``i_hint_data``            in     [63:0]            Hint word (section 3.4)
   =========================  =====  ================  ============================================

3.2 Stream handshake
--------------------

The report, hint, burst-event and grant streams use one valid and ready
pair each. A word is transferred on a rising clock edge at which both
valid and ready are high. Once the source raises valid it must hold valid
and the data unchanged until the transfer. The block never makes a ready
depend combinationally on the valid of the same stream, and it drives every
ready low while ``i_rst_n`` is low and during the initialization sweep.
``o_grant_last`` and ``o_grant_fallback`` are qualified by
``o_grant_valid`` and are stable with the data.

``i_frame_sync`` is a single-cycle pulse. A pulse that lasts longer counts
once, at its first cycle.

3.3 Report word
---------------

A report gives the buffer occupancy of one allocation, left after the
burst that carried it. The framer forwards one report for every report
field it receives.

.. table:: Report word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   8:0        ``alloc``       Allocation index within the port
   11:9       reserved        Zero
   15:12      ``rx_tag``      Frame tag of the grant whose burst carried the report, or of the
                              frame in which it was received when no grant carried it
   39:16      ``occupancy``   Words waiting, saturated by the ONU at 16,777,215
   =========  ==============  ================================================================

3.4 Hint word
-------------

A hint announces the latency-critical demand of one allocation for the
next frame of its port.

.. table:: Hint word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   8:0        ``alloc``       Allocation index within the port
   10:9       ``port``        Port
   15:11      reserved        Zero
   31:16      ``words``       Payload words wanted in the next frame
   63:32      reserved        Zero
   =========  ==============  ================================================================

3.5 Burst-event word
--------------------

The burst receiver of each port reports what it sees on the receive
timeline. ``value_a`` and ``value_b`` depend on the kind.

.. table:: Burst-event word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   3:0        ``kind``        Event kind, table below
   7:4        ``rx_tag``      Frame tag of the frame in which the event was received
   14:8       ``onu``         ONU index within the port
   23:15      ``alloc``       Allocation index within the port
   39:24      ``value_a``     First value
   63:40      ``value_b``     Second value
   =========  ==============  ================================================================

The event kinds are the following.

.. table:: Burst-event kinds

   ======  ===================  ===============================================================
   Kind    Name                 Values
   ======  ===================  ===============================================================
   1       ``START``            ``value_a``: receive position of the burst's first word
   2       ``END``              ``value_a``: receive position of the burst's last word
   3       ``LOSS``             ``value_a``: expected receive position of the lost burst
   4       ``IDLE_ENERGY``      ``value_a``: receive position of energy where no burst was due
   5       ``USAGE``            ``value_a``: granted words, ``value_b``: used words
   6       ``RANGING``          ``value_b``: measured equalization delay in words
   other   reserved             Malformed (section 16)
   ======  ===================  ===============================================================

3.6 Grant word
--------------

Each entry of a published list is one 64-bit grant word. The start is the
ONU's transmit position of its first payload word (section 10).

.. table:: Grant word

   =========  ===================  ============================================================
   Bits       Field                Meaning
   =========  ===================  ============================================================
   8:0        ``alloc``            Allocation index, zero for a serial-number window
   15:9       ``onu``              ONU index, zero for a serial-number window
   33:16      ``start``            Transmit start of the first payload word
   49:34      ``size``             Payload words
   51:50      ``profile``          Burst-profile index of the ONU
   52         ``report``           The ONU must send a report in this grant
   53         ``mgmt``             The grant carries a management slot
   54         ``first_of_burst``   First grant of its burst
   55         ``last_of_burst``    Last grant of its burst
   56         ``fallback``         Entry of a fallback list
   58:57      ``kind``             0 dynamic, 1 window, 2 serial-number, 3 ranging
   62:59      ``frame_tag``        Frame tag of the frame the list governs
   63         reserved             Zero
   =========  ===================  ============================================================
