1. Overview
===========

Gatineau-DBA (``gdb_top``) is the upstream bandwidth scheduler of four
10-Gb/s TDM-PON ports. For every port and every 125 us frame it decides which
allocation transmits upstream, when, and for how long, and it hands the
result to the port's framer as a grant list. Fixed, assured, non-assured,
best-effort and latency-critical services are scheduled together.

The block runs on one clock of 311.04 MHz. One upstream word is 32 bits, so
one cycle is one word of the upstream timeline and a frame is 38,880 cycles.
Every position and size at the ports is given in words.

The schedule of one port follows its frame. Reports and hints arrive during
frame k. At the port's report cutoff in frame k the solver computes the
grants of upstream frame k+1, the placer lays them on the frame's receive
timeline, and the list is published at the port's list deadline, still in
frame k. During frame k+1 the burst supervisor compares the bursts that
arrive with the same list.

The block contains the following units.

.. table:: Units

   ======================  ==========================  ==============================================
   Unit                    Module                      Function
   ======================  ==========================  ==============================================
   Register and tables     ``gdb_regs``                APB4 host port, shadow and active tables, commit
   Frame timer             ``gdb_frame_timer``         Word position, cutoff and deadline, frame count
   Report ingress          ``gdb_report_ingress``      Reports, hints, occupancy, active lists, polls
   Traffic monitor         ``gdb_traffic_monitor``     Demand estimate of non-reporting allocations
   Credit engine           ``gdb_credit_engine``       Assured and peak token buckets
   Allocation solver       ``gdb_solver``              Tiered passes with weighted max-min sharing
   Timeline placer         ``gdb_placer``              Windows, ONU bursts and grant positions
   Discovery and ranging   ``gdb_discovery``           Quiet windows, ranging, equalization delay
   Power coordinator       ``gdb_power``               ONU power states, unit enables, RAM sleep
   Burst supervisor        ``gdb_burst_supervisor``    Lost, late and rogue bursts
   Grant output            ``gdb_grant_output``        List buffers, publish, fallback, framer streams
   ======================  ==========================  ==============================================
