Formal proofs
=============

We prove a handful of small units with SymbiYosys where simulation is weakest:
order, nothing lost or duplicated, exclusive use of IDs and credits, and
progress within a bound. Each proof has its own folder under ``formal/`` with a
``.sby`` file and a harness module ``akm_<name>_formal``. The harness
instantiates the unit at a small size, drives every input freely, narrows the
inputs with ``assume`` to what the neighbours of the unit can send, and states
the properties as immediate assertions. Yosys reads the design through
``read_slang``, which takes immediate assertions or a clocked ``assert
property`` of one expression only, so that is the form we use.

``make formal`` is a step of ``make ci``. It runs ``scripts/formal.sh``, which runs every task of every
``formal/*/*.sby`` file and prints one line per task with its mode, depth and
run time. A task passes only when SymbiYosys exits cleanly with PASS. A FAIL,
ERROR, UNKNOWN or time-out fails the target, and so does a missing tool. The
work folders go to ``build/formal``.

Harness conventions
-------------------

Reset is asserted in the first cycle and is free afterwards, so every proof
also covers a reset at any point of a run. The harness models restart with the
unit.

A tracked value (a FIFO word, an ID, the n-th burst of one AXI ID) is a free
input that an assumption holds constant over the run. The solver may pick any
value, so the property holds for all of them. We do not use the ``anyconst``
attribute because ``read_slang`` drops it.

A full proof uses k-induction (``mode prove``). Where a property is not
inductive on its own, the harness adds helper assertions over the internal
state of the unit, reached by hierarchical names (pointers, counters, list
links). They are proved together with the properties and are listed below as
helpers.

The same properties are written again as concurrent SVA for Verilator.
Most already sit in the unit checkers under ``rtl/``. The rest are in
``akm_<name>_sva.sv`` files in the units' RTL folders, which are bound checkers
listed in the unit checker file lists (``rtl/mem/mem_chk.f``,
``rtl/ingress/ingress_chk.f`` and ``rtl/host/host_chk.f``), so every unit and
top-level test runs them.

Results
-------

Run times are wall clock, measured by one whole ``make formal`` run on the
tree of commit ``e1c0236`` (the RTL and harnesses are unchanged since). The
machine was shared and heavily loaded (a load average of about 20 on eight
cores), so the times are long. The whole target took 1,806 s, and the
``mig_commit`` task alone 1,404 s, of which its solver used 295 s of
processor time. Every task passed.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Mode
     - Result
     - Run time
   * - ``fifo/depth3``
     - ``akm_fifo``, depth 3, 4-bit words
     - proof, k-induction depth 8
     - pass
     - 5 s
   * - ``fifo/depth4``
     - ``akm_fifo``, depth 4, 4-bit words
     - proof, k-induction depth 8
     - pass
     - 7 s
   * - ``host_credit/prove``
     - ``akm_host_req_in``, ``akm_host_grant_out``, ``akm_host_snoop``
     - proof, k-induction depth 8
     - pass
     - 24 s
   * - ``host_credit/slots``
     - the same, entry-level checks
     - bounded, depth 12
     - pass
     - 190 s
   * - ``mem_ids/entries4``
     - ``akm_mem_id_pool`` and ``akm_mem_ready_lists``, 4 IDs, 3 sources
     - proof, k-induction depth 6
     - pass
     - 60 s
   * - ``mig_commit/bmc``
     - ``akm_mig_slot`` and ``akm_mig_lookup``, two slots, four lines, two
       lanes
     - bounded, depth 24
     - pass
     - 1,404 s
   * - ``rr_arb/n4``
     - ``akm_rr_arb``, N = 4
     - proof, k-induction depth 8
     - pass
     - 3 s
   * - ``wtrack/out2``
     - ``akm_ingress_wtrack`` at full size, constrained source
     - bounded, depth 12
     - pass
     - 101 s

A cover run of the ``mig_commit`` harness first reaches a shootdown at step
22, so depth 24 covers one whole operation from reset but not two in a row.
The script runs the tasks one after another. The ``mig_commit`` task is
limited to 1,500 s by its own ``timeout`` option, and on this loaded machine
it came within 100 s of that limit. If it runs out, the task and the target
fail.

FIFO
----

The harness tracks one word value. While a copy of it is inside, the
environment does not push a second one, so every pop of that value must be
this copy. The harness counts the words ahead of it and checks the order,
the count and the flags.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``tracked_in_turn``
     - A pop returns the tracked value exactly when the tracked copy is inside
       and no word is ahead of it. So it is not lost, not duplicated and
       leaves in order.
   * - ``count_matches``
     - ``count`` equals pushes minus pops.
   * - ``count_in_range``
     - ``count`` never exceeds the depth.
   * - ``pop_valid_iff_count``, ``push_ready_iff_not_full``
     - The flags follow the count.

Helpers relate the pointers to the count and place the tracked word in
``storage`` at its offset from the read pointer. In Verilator the same
properties are in ``akm_fifo_chk`` (``pop_data_in_order`` with
``model_depth_matches`` for every word rather than one, ``count_step``,
``count_in_range``, ``pop_valid_iff_count``, ``push_ready_iff_not_full``),
which is bound to every FIFO. The library testbench runs depth 4. No
simulated FIFO has depth 3.

Round-robin arbiter
-------------------

For each requester the harness counts the grants that go to others while it
keeps asking, and the count must stay below N. A requester held high is
therefore granted within N grants (N advances with a grant). The grant must
be one-hot, only to requesters, and ``grant_idx`` must match it. The helper
``wait_and_distance`` bounds the count by the distance from the priority
pointer to the requester. ``akm_rr_arb_chk`` holds the same properties as
concurrent SVA (``grant_onehot0``, ``grant_to_requester``,
``grant_valid_iff_request``, ``grant_idx_matches``, ``no_starvation``).

Memory port IDs
---------------

The ID pool and the ready lists are wired as in ``akm_mem_port``. An ID taken
from the pool goes to memory, comes back in any order, waits in the ready
list of the source that took it, and returns to the pool when that source
accepts the answer. The memory model answers only IDs it holds, once each, and
a source only takes from a non-empty list. The harness also tracks one ID
through its list.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``take_free_id``
     - An ID is never handed out while it is outstanding.
   * - ``release_outstanding_id``
     - Every returned ID was taken and answered.
   * - ``release_to_owner``
     - It returns through the list of the source that took it.
   * - ``available_iff_free``
     - The pool offers an ID exactly when one is free.
   * - ``tracked_in_turn``, ``nonempty_matches``
     - Each list hands out its IDs once each, in answer order.

The helpers state that every ID not in use is either free in the pool's
bitmap or on offer, never both, and that each list is a chain from its head
through the link RAM holding exactly the answered IDs of its source, whose
second ID (in flops or on the RAM output) is the head's link. In Verilator the
properties are in ``akm_mem_id_pool_chk`` (``take_free_id``,
``release_taken_id``, ``available_iff_free``), ``akm_mem_ready_lists_chk``
(``pop_in_order``, ``push_unlisted_id``, ``nonempty_matches``,
``second_matches``) and ``akm_mem_port_chk`` (``read_release_answered``,
``write_release_answered``). The owner check is in
``rtl/mem/akm_mem_ids_sva.sv``, bound to ``akm_mem_port``.

The time in the table for ``mem_ids/entries4`` predates the bitmap pool and
the link RAM. With them the task passed in 127 s when run alone with ``sby``
on its own file. ``release_never_refused`` was dropped with the pool's return
FIFO, which it guarded.

Device ingress write tracking
-----------------------------

``akm_ingress_wtrack`` takes its sizes from ``akm_pkg`` (32 slots, 6-bit IDs),
so it runs at full size with a constrained source. The harness tracks the n-th
burst of one AXI ID since reset, with n and the ID free. A source model counts
the beats owed per slot and acknowledges no more than that, from any bank or
as a dropped beat, in any cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``b_has_burst``
     - No B for an ID without a burst of that ID outstanding.
   * - ``b_in_order``
     - The n-th B of the ID comes after the last beat of its n-th burst.
   * - ``b_resp_matches``
     - It carries that burst's response (DECERR, else SLVERR after an error
       beat, else OKAY).
   * - ``b_not_idle``
     - While the oldest burst of an ID has all its beats for a second cycle,
       BVALID is high.
   * - ``b_within_bound``
     - That burst's B leaves before it has waited (bursts in flight + 3)
       cycles with BREADY high.
   * - ``alloc_free_slot``, ``alloc_lowest_slot``
     - A slot is never handed out with beats owed, and it is the lowest free
       one.

``b_in_order`` and ``b_resp_matches`` together mean that every burst gets
exactly one B, in AW order per ID. The source is limited to two IDs, bursts of
one or two beats and at most two bursts in flight, because the solver time
grows about threefold per step. With more bursts in flight the depth that fits
in the run time is too short to reach the wait bound. The concurrent SVA
version, ``rtl/ingress/akm_wtrack_sva.sv``, checks every ID with the bound
at 32 bursts in flight (35 cycles). It numbers every burst at its AW and keeps
completion and response per burst, because a slot can be handed out again
while the B of its previous burst still waits in the output queue. It sees a
burst as done one cycle after its last beat, still no later than the
earliest B. ``akm_ingress_wtrack_chk`` adds the slot-level ``response_in_order``.

Host link credits
-----------------

The harness puts the link input registers of ``akm_host_agent`` in front of
``akm_host_req_in``, ``akm_host_grant_out`` and ``akm_host_snoop`` and models
the host's credit counts on every channel. The host sends only with a credit
in hand and holds at most 63 credits per channel, the range of the credit
counters.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``tx_rsp_has_credit``, ``tx_dat_has_credit``, ``tx_snp_has_credit``
     - Nothing leaves on tx_rsp, tx_dat or tx_snp without a host credit.
   * - ``request_credits_bound``
     - Request credits held by the host or in flight plus used request
       entries never exceed 16.
   * - ``answer_credits_bound``
     - The same credits plus answers owed never exceed the 32 answer slots.
   * - ``request_has_credit``
     - A credited request is never refused for lack of a credit.
   * - ``request_entry_free`` (bounded)
     - A credited request with a known opcode always finds a free entry.
   * - ``write_credits_bound`` (bounded)
     - Write-data credits out plus stored beats never exceed 16.
   * - ``write_beat_has_credit`` (bounded)
     - A credited WRITE beat is never refused for lack of a credit.

The first six are proved. The helpers equate the unit's credit counters with
the host model and the request count with the bank queue contents. The
entry-level and write-data checks need the contents of every queue for
induction, so the ``slots`` task checks them to depth 12 only. The concurrent
SVA versions are ``rtl/host/akm_host_credit_sva.sv`` (tx, bound to
``akm_host_agent`` at the link pins) and
``rtl/host/akm_host_credit_rx_sva.sv`` (rx, bound to
``akm_host_req_in``). Snoop data beats are not modelled, because they use the
space reserved by the snoop and not the rx data credits.

Not covered
-----------

The copied-bitmap and commit logic of the migration engine is proved only to
depth 24, which is one operation from reset, so a second operation in the
same slot is not covered. The properties are those of
``formal/mig_commit/akm_mig_commit_formal.sv`` (commit only with every line
copied and lane writes drained, destination reads only for copied lines,
writes never to the destination alone, no copy read overlapping a source
write), and each is also a concurrent assertion in the slot and lookup
checkers. The memory port ID proof runs at 4 IDs only.
At 8 IDs the induction step did not finish within ten minutes, so that task
was left out. The ingress write tracker is only bounded,
with the source limits above. The host agent is proved unit by unit with its
input registers modelled, not as the whole ``akm_host_agent``.
