Test plan
=========

The block is verified against one transaction-level model and one device model, both written from the interface
specification without reading the RTL. Tests drive the ports with cocotbext-axi and cocotbext-apb, check data with
check symbols computed through galois, and run on Verilator with every bound checker and random initial state.

Models
------

- ``dv/qdc_tb/device_model.py`` sits behind the slot interface. Every DRAM clock it checks each timing rule of the
  specification, the refresh deadline and the command-bus occupancy, and it raises on the first violation with the
  rule's name. It stores bursts per device, returns read bursts at the exact due cycle, and can corrupt a chosen
  device or delay and drop a burst.
- ``dv/qdc_tb/tlm.py`` keeps each line byte by byte with the free-order outcomes of the specification, B order,
  per-ID R order and beat counts.
- ``dv/qdc_tb/ecc_ref.py`` builds expected bursts and is cross-checked with galois.
- ``dv/qdc_tb/test_models.py`` checks the models themselves, including planted tRCD, tFAW and refresh violations.

Top-level tests
---------------

========================================= ===============================================================
test                                      what it shows
========================================= ===============================================================
``test_directed``                         full, partial and no-op writes, reads of each, forwarding
``test_axi_errors``                       every AXI error case with its beat count and response
``test_random_mix``                       random reads and writes on fixed seeds with R and B backpressure
``test_random_same_line_storm``           many requests on few lines, merge, lock and predecessor paths
``test_two_merged_partials``              a read of a line with two merged partial writes
``test_core_reset_mid_traffic``           core reset alone under traffic, access in the first cycle after
``test_apb_reset_mid_traffic``            APB reset alone under traffic, access in the first cycle after
``test_single_device_failures``           stuck-at and random failure of each of the ten devices, corrected
``test_two_device_failure``               two failing devices give SLVERR
``test_poisoned_fill``                    uncorrectable fill poisons the line, a full rewrite clears it
``test_phy_fatal_late_burst``             one late burst: fatal status, no later read returns OKAY
``test_phy_fatal_missing_burst``          one missing burst, the same outcome
``test_rank_switch_in_faw``               rank switches inside a four-activate window
``test_throughput_random_read``           random reads over both ranks with refresh, target 70%
``test_throughput_sequential_read``       sequential reads on one ID, target 90%
``test_throughput_read_write``            random 2:1 reads and writes, target 60%
========================================= ===============================================================

Unit testbenches
----------------

- ``dv/unit/queues``: the ordering rules of both queues against a Python model, with a directed test for every
  counterexample of the ordering models, and the fatal PHY error with a full write queue.
- ``dv/unit/ecc``: encoder and decoder against galois, PHY launch and capture timing and the fatal cases. Its
  refresh tests check the refresh bounds of the specification under idle and queued banks, pull-in, the block
  around urgent refreshes, same-bank refresh, the urgent-set order of DR-12 and both RFM modes.
- ``dv/unit/regs``: every register, PSLVERR case and reset of one domain alone, and the RAM wrapper in flop and
  macro form.

Planned
-------

These cases wait for their units:

- A timing-checker testbench of its own that drives picks and maintenance requests and checks every issued
  command with the device model's rules.
- The DR-1 drain cases b to d, DR-2 with a capped partition, DR-8, DR-12, DR-13 and the second review's cases 3 and
  6, with the accounting, refresh and row-hammer units.
- Hit-streak cap (second review, case 5): one tenant loops over row hits of a bank while another waits for a
  different row of it. The waiting read must complete within the isolation bound.
- A read waiting on a partial entry whose predecessor has not sent its WR, under a steady read stream (second review,
  case 1), with a bound on its latency.
