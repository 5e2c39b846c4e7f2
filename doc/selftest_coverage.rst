Self-test coverage
==================

The requirements ask the periodic checker self-test to detect at least 95 % of the stuck-at
faults of the synthesized checker and commit-gate netlist. This guide gives the measurement,
its result and the faults that stay undetected. The self-test itself is described in the
specification's section "Self-test".

Measurement
-----------

You run the measurement with ``make selftest-coverage``. It is not part of CI, because it takes
far longer than the CI budget. It needs kyupy and numba in a virtual environment (measured
with kyupy 0.0.5 and numba 0.68.1):

.. code-block:: sh

   python3 -m venv build/venv
   build/venv/bin/pip install kyupy numba
   make selftest-coverage SELFTEST_FAULTS=500

The target synthesizes the checker and the gate of the large build alone, behind the wrapper
``dv/unit/selftest/tb_selftest_cov_top.sv``, which brings every input and output of both to a
port. It then runs the unit testbench, which writes the checker and gate inputs of one clean
round (the sequences of all four pairs, 4,120 test groups, at resume PC ``0x1000``), and
simulates stuck-at faults with kyupy over three cycles from the reset state: fetch start, the
test group in CK and the test group in WB.

A fault is detected when, in any test group, an output that the self-test reads or the resume PC
that the gate loads differs from the fault-free run. The outputs that the self-test does not
read are the bypass views of the WB records and the pending-replay flag, which only holds a test
back. Faults sit on both values of every line of the gate-level model, in which each cell is
split into simple gates. Equivalent faults are not merged. The lines behind unused cell outputs
(the carry of a full adder that nothing reads) are left out and counted apart.

``SELFTEST_FAULTS=0``, the default, simulates the whole list. A sample is drawn with seed 1, and
its confidence interval is the normal approximation at 95 %. Each fault is dropped at the first
of 16 interleaved pattern chunks that detects it.

Results
-------

======================== =====================================================================
Figure                   Value (``make selftest-coverage``, large build)
======================== =====================================================================
netlist                  18,711 cells, 3,729 registers
fault list               415,964 faults on 207,982 lines, 28,368 faults of unused outputs
                         left out
first pattern set        66.0 % (264 of 400 sampled faults), plus or minus 4.6 %
second pattern set       68.6 % (343 of 500 sampled faults), plus or minus 4.1 %
target                   95 %, missed
======================== =====================================================================

The first pattern set flipped each record bit in a lane chosen by the LFSR and placed pair
``p`` on slot ``p``. The second, which is the one in the RTL, flips every bit in both lanes,
places the pairs on rising slots with gaps, and adds 32 groups at random bundle PCs. Neither run
reached the sample of 10,000 faults that a stated interval of about 1 % needs, because on the
shared machine each fault took about three seconds of wall time with two processes. The whole list was not run.

Undetected faults
-----------------

The table groups the 157 undetected faults of the second run by the outputs or registers that
they reach first. A group that reaches many outputs lies in the gate's shared decision logic.

========================================================= ============ ============
Faults reach first                                        stuck at 0   stuck at 1
========================================================= ============ ============
the shared commit and trap logic (over 90 outputs)        21           18
WB register bits of single lanes                          16           12
loop setup count and field                                16           4
trap value                                                13           4
store data codeword and strobes                           5            4
resume PC registers (hold path and copies)                5            3
CSR write data and address                                6            1
bypass views of the WB records (not read)                 2            4
GPR and accumulator write ports                           3            3
commit record slot bits                                   3            2
field masks and fast verdict                              1            3
BTB target and next resume PC                             2            1
serialization, retired count and copy errors              3            2
========================================================= ============ ============

Most of them need patterns that the second set applies too rarely:

- The trap value and the trap cause of a lane are selected only when that lane holds the first
  exception of a group. The trap class has 16 tests per sequence, and most of them trap on a
  lower pair than the one under test.
- The loop setup outputs and the CSR write mux follow LPSETUP and CSR operations, which the
  random operation field holds in about one group in a hundred.
- The gate's debug halt, debug PC write and boot address paths are held at one value in every
  test group, so their faults at the other value cannot be found by the self-test.
- The copy comparators of the triplicated resume PC see equal copies in every test group, so
  their faults that report no difference stay hidden, as do the hold and kill inputs of the
  checker, which the test group forces off.
