Fault coverage of the reference circuit
=======================================

The reference circuit under test is a scan-wrapped 32-bit multiply-accumulate
and CRC-32 datapath (``mb_cut_mac_crc``) with 216 scan flops. Operand and
control inputs enter through wrapper cells, and the result port leaves through
an output register, so every input is set and every output is seen through the
chains. In test mode the operand cells rotate on a capture pulse instead of
loading the functional inputs, so the second pulse of a launch-on-capture pair
launches transitions into the multiplier. ``mb_cut_domain`` stitches the
datapath into the first chains of a domain and fills the remaining positions
with shift flops that hold while scan-enable is low.

How we measure
--------------

We synthesize ``mb_cut_mac_crc`` with Yosys to two-input gates, multiplexers
and flops, and load the netlist into kyupy. The chains are traced on the
netlist by one shift with random contents, so the model does not depend on
flop names.

- The fault list holds stuck-at-0 and stuck-at-1 on every gate output and
  every fanout branch, uncollapsed (25,898 faults). The shift flops of the
  padding are not in the netlist. A fault on them breaks the chain and shows
  in every signature.
- The patterns are the chain loads of the two POST segments of domain 0 with
  the reset tables and 200-flop chains, as the logic self-test model computes
  them from the PRPG and the phase shifter: 4,096 patterns. Segment 1 applies
  its 2,048 patterns with launch-on-capture.
- A stuck-at fault is detected when the captured flop values differ from the
  good circuit in at least one flop, with the fault present in every capture
  pulse of the record. The reset tables mask no chain, so every flop reaches
  the MISR. Aliasing in the MISR is not counted.
- Faults that no capture detects get one shift cycle with scan-enable high
  over 256 of the loads. This finds faults on the scan-in legs of the scan
  multiplexers, on scan-enable and on the scan-out ports.
- Transition faults (slow-to-rise and slow-to-fall on the same lines) are
  simulated on the launch-on-capture patterns of segment 1. The first pulse
  launches and the second captures, and a fault is detected when the second
  capture differs from the good circuit.
- A fault counts as a functional-port fault when its line is driven from
  primary inputs alone or reaches no flop and no scan-out port. Test mode
  holds these lines or cannot see them, so the test coverage leaves them out.

The figures are printed by ``python3 dv/model/fault_coverage.py``, which takes
about five minutes on one core. ``--patterns N`` runs a shorter check.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Fault model
     - Patterns
     - Faults
     - Detected
     - Coverage
     - Port faults
     - Test coverage
   * - Stuck-at
     - 4,096
     - 25,898
     - 25,261
     - 97.54 %
     - 637
     - 100.00 %
   * - Transition, launch on capture
     - 2,048
     - 25,898
     - 23,586
     - 91.07 %
     - 1,300
     - 95.89 %

The stuck-at coverage meets the 90 % target. Every stuck-at fault left
undetected sits on the functional ports, so no random-pattern resistant fault
remains inside the datapath. We have not sorted the 1,012 transition faults
left inside it.

Limits
------

- The figures come from the Yosys netlist of the datapath, not from the
  standard-cell netlist of the block.
- The shift-path check uses a single shift cycle, and the MISR and X-masks
  are not part of the fault simulation.
