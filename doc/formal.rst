Formal proofs
=============

SymbiYosys checks the blocks whose faults simulation finds least reliably:
the queue (``hal_fifo``), the round-robin arbiter (``hal_rr_arb``) and the two
linked lists that chain tags (``hal_cq_list`` and ``hal_tag_list``). Each
block is instantiated small inside a wrapper in ``formal/`` next to a
reference model written from the block's contract, and the wrapper compares
the two every cycle. The RTL is read unchanged. ``make formal`` runs
``formal/run_formal.py``, which runs every ``formal/*.sby`` under
``build/formal/`` and fails on any result other than PASS, a time-out
included.

Every property is written twice in its wrapper. The ``FORMAL`` branch states
it as an immediate assertion on a named signal, the form the proof reads.
The other branch states it as concurrent SVA, which ``tb_formal`` runs in the
simulator and in Verilator through ``formal/tests.list`` with constrained
random stimulus. The environment constraints are ``assume`` statements in the
proof and concurrent ``assume property`` checks in simulation, so an illegal
stimulus from the testbench is reported.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Block
     - Property
   * - ``hal_fifo``
     - ``count_o`` equals pushes accepted minus pops since reset or flush
   * - ``hal_fifo``
     - ``in_ready_o`` is asserted exactly when the model is below ``DEPTH``
   * - ``hal_fifo``
     - ``out_valid_o`` is asserted exactly when the model is not empty
   * - ``hal_fifo``
     - ``out_data_o`` is the oldest entry of the model while ``out_valid_o``
       is asserted, so data is delivered in order and none is lost or
       duplicated
   * - ``hal_rr_arb``
     - the grant is one-hot or zero and goes only to a requester
   * - ``hal_rr_arb``
     - ``grant_valid_o`` is the OR of the requests and ``grant_index_o``
       names the granted bit
   * - ``hal_rr_arb``
     - the grant equals that of a reference arbiter that searches from the
       index after the last advanced winner
   * - ``hal_rr_arb``
     - a request held high is passed over by at most N-1 advances
   * - ``hal_cq_list``
     - ``nonempty_o`` of every list matches the model
   * - ``hal_cq_list``
     - a pop returns the oldest tag of its list
   * - ``hal_cq_list``
     - a list blocked by ``pop_allowed_o`` is unblocked in the next cycle
   * - ``hal_tag_list``
     - ``head_valid_o`` is never asserted for an empty list or an unused
       function
   * - ``hal_tag_list``
     - a pop takes the oldest tag of its function
   * - ``hal_tag_list``
     - a non-empty list without a valid head has one in the next cycle

The list environments append a tag only while it is on no list, or in the
cycle it is popped, so each tag has exactly one owner. A pop is issued only
to a list that is not empty and allows it. A ``clear_i`` of a list in
``hal_cq_list`` drops its tags and any append to it in the same cycle.

The RAM-backed queue is checked with sequence numbers in place of free data.
Each push carries the count of earlier pushes and each pop must return the
count of earlier pops. This is sound because the queue never inspects its
data.

Results
-------

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Engine
     - Result
     - Run time
   * - ``fifo_3``
     - flops, ``DEPTH`` 3, 4-bit data
     - abc pdr
     - proved
     - 11 s
   * - ``fifo_4``
     - flops, ``DEPTH`` 4, 4-bit data
     - abc pdr
     - proved
     - 14 s
   * - ``fifo_ram_65``
     - RAM, ``DEPTH`` 65, 64-bit data
     - abc bmc3
     - no failure in 15 cycles
     - 139 s
   * - ``arb_4``
     - N 4
     - abc pdr
     - proved
     - 5 s
   * - ``arb_5``
     - N 5
     - abc pdr
     - proved
     - 74 s
   * - ``cq_list``
     - 2 lists, tags 0 to 3
     - abc bmc3
     - no failure in 12 cycles
     - 125 s
   * - ``tag_list``
     - functions 0 and 1, tags 0 to 3
     - abc bmc3
     - no failure in 11 cycles
     - 95 s

Run times are wall-clock times of one run of ``formal/run_formal.py``, the
command of ``make formal``, with the proofs in parallel on eight cores. A
second run on the same machine took up to twice as long.

The flop queue and the arbiter are proved for all depths of execution. The
other three are bounded. The bounded runs slow by about a factor of two with
every cycle added, so their depths were set to keep each run within a few
minutes. At 15 cycles the RAM queue never fills, so its full condition is
left to simulation, where ``tb_formal`` holds it full for several thousand
cycles.

Limits
------

The two lists take their tag width and the size of their next-pointer RAM
from the package, so they cannot be made small. The proofs use the full
1,024-entry tag space and restrict the environment to four tags and two
lists (two functions for ``hal_tag_list``, whose 16 lists are fixed).
Reachable states then hold only those tags.

The proofs of the lists and of the RAM queue replace ``hal_ram_1r1w`` with
``formal/ram_1r1w_abstract.sv``, a single array with the same one-cycle read
and read-before-write behaviour. The macro tiles and the row decode of the
real wrapper made the first cycles of the bounded runs intractable.
Simulation of ``tb_formal`` uses the real wrapper and macro models.

The tag free list sits inside ``hal_tag_ctx`` together with its reset loader
and cannot be instantiated alone. It is a RAM-backed ``hal_fifo`` of 1,024
tags, the configuration that ``fifo_ram_65`` checks at a smaller depth.

When an ``abc pdr`` run fails, SymbiYosys cannot convert its counterexample
into a trace for these wrappers and ends in ERROR, which ``make formal``
counts as a failure. The trace must then come from another engine.
