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

A tracked value (a FIFO word, an ID) is a free input that an assumption holds
constant over the run. The solver may pick any value, so the property holds for
all of them. We do not use the ``anyconst`` attribute because ``read_slang``
drops it. A tracked event (one AXI write burst) is picked by a free input at
the cycle it happens, so any one of them can be the tracked one.

A full proof uses k-induction (``mode prove``). Where a property is not
inductive on its own, the harness adds helper assertions over the internal
state of the unit, reached by hierarchical names (pointers, counters, list
links). They are proved together with the properties and are listed below as
helpers. A task may also assume helpers that another task has proved on the
same harness with the same assumptions, because every reachable state
satisfies them. The write-data credit proof does this.

The same properties are written again as concurrent SVA for Verilator.
Most already sit in the unit checkers under ``rtl/``. The rest are in
``akm_<name>_sva.sv`` files in the units' RTL folders, which are bound checkers
listed in the unit checker file lists (``rtl/mem/mem_chk.f``,
``rtl/ingress/ingress_chk.f``, ``rtl/host/host_chk.f`` and
``rtl/bank/bank_chk.f``), so every unit and top-level test runs them.

Results
-------

In the background of the last ``.ci/run`` (fresh clone of commit
``0ecd962``, a lightly loaded eight-core machine) all 14 tasks passed in
248 s of wall clock and 236 s of processor time. The slowest were
``host_credit/entries`` (90 s), ``mem_ids/entries8`` (36 s) and
``host_credit/slots`` (23 s).

The run times below are wall clock, from one whole ``make formal`` run on the formal
and RTL files of commit ``f8ee09e``, with the Verilator build of a unit
testbench and its tests running beside it. The machine was shared, with a
load average of 20 to 25 on eight cores. Every task is a complete proof by
k-induction, none is bounded, and all 14 tasks passed. The target took 887 s
of wall clock and 595 s of processor time (586 s user, 9 s system).
A second run on commit ``e0872cc``, which adds only a cover statement to the
fence harness, passed all 14 tasks in 806 s of wall clock and 644 s of
processor time at a load of 23 to 25, with no other build of ours beside
it. Its slowest tasks were ``host_credit/entries`` (328 s), ``mem_ids/entries8``
(105 s) and ``fence/prove`` (80 s).

An earlier run of the 11 tasks before these changes, at a load average of up
to 60, passed every task but ``fence/prove``, which reached its 900 s limit
after Yosys had spent 13 minutes reading the bank files.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Mode
     - Result
     - Run time
   * - ``fence/prove``
     - ``akm_bank_stages`` and ``akm_bank_decide`` of one bank, reduced
       configuration, free fence
     - proof, k-induction depth 2
     - pass
     - 67 s
   * - ``fence/flip``
     - the same, fence from ``akm_mig_flip`` at full size
     - proof, k-induction depth 2
     - pass
     - 64 s
   * - ``fifo/depth3``
     - ``akm_fifo``, depth 3, 4-bit words
     - proof, k-induction depth 8
     - pass
     - 3 s
   * - ``fifo/depth4``
     - ``akm_fifo``, depth 4, 4-bit words
     - proof, k-induction depth 8
     - pass
     - 3 s
   * - ``host_credit/prove``
     - ``akm_host_req_in``, ``akm_host_grant_out``, ``akm_host_snoop``
     - proof, k-induction depth 8
     - pass
     - 9 s
   * - ``host_credit/slots``
     - the same, write-data checks, entry helpers assumed
     - proof, k-induction depth 1
     - pass
     - 73 s
   * - ``host_credit/entries``
     - the same, entry-level checks
     - proof, k-induction depth 1
     - pass
     - 342 s
   * - ``mem_ids/entries4``
     - ``akm_mem_id_pool`` and ``akm_mem_ready_lists``, 4 IDs, 3 sources
     - proof, k-induction depth 1
     - pass
     - 10 s
   * - ``mem_ids/entries8``
     - the same, 8 IDs, 3 sources
     - proof, k-induction depth 1
     - pass
     - 113 s
   * - ``mem_ids/entries4_sources7``
     - the same, 4 IDs, 7 sources
     - proof, k-induction depth 1
     - pass
     - 37 s
   * - ``mem_ids/pool128``
     - ``akm_mem_id_pool`` alone, 128 IDs
     - proof, k-induction depth 1
     - pass
     - 16 s
   * - ``mig_commit/prove``
     - eight ``akm_mig_slot`` (four lines, two buffers), ``akm_mig_lookup``
       (four lanes) and ``akm_mig_retire``
     - proof, k-induction depth 2
     - pass
     - 36 s
   * - ``rr_arb/n4``
     - ``akm_rr_arb``, N = 4
     - proof, k-induction depth 8
     - pass
     - 2 s
   * - ``wtrack/out4``
     - ``akm_ingress_wtrack`` at full size, 4 IDs, bursts of up to 4 beats,
       4 bursts in flight
     - proof, k-induction depth 1
     - pass
     - 101 s

The ``host_credit/entries`` proof takes the most time, and both fence tasks
spend most of theirs in Yosys reading the bank files. The three new tasks
(``fence/flip``, ``mem_ids/entries4_sources7`` and ``mem_ids/pool128``) took
117 s together, and ``wtrack/out4`` took 101 s, where ``wtrack/out2`` had
taken 64 s in an earlier run at a load of 27 to 38. Every task stayed well within its limit here, but the limits
are wall clock, and at a load near 60 a task can still reach its limit.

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
bitmap or on offer, never both. For the lists they give every answered ID a
place. When an ID is answered, a ghost register of the harness notes its place
as the pop count of its list plus the list's length, and each list counts its
pops in ``head_place``. The helpers then say that:

- every answered ID sits at a place between the head and the tail of its
  owner's list (``place_in_list``), and no two answered IDs of one list share
  a place (``places_distinct``),
- the head, the second ID (in flops or on the RAM output) and the tail are
  answered IDs of the list at the first, second and last place
  (``head_at_place``, ``second_at_place``, ``tail_at_place``),
- the link of every answered ID except the tail names the answered ID at the
  next place (``link_to_next``),
- each list's length equals the popcount of the answered IDs of its owner
  (``count_is_owned``), and the tracked ID sits at its count of IDs ahead of
  it (``tracked_at_place``).

Each of these reads one link at a time. The helpers used before followed the
chain of links from the head, one read per place, and counted the answered IDs
against the list lengths, and with them the induction step at 8 IDs did not
finish within 600 s. The task maps the small RAMs to flops (``memory_map``).

In Verilator the properties are in ``akm_mem_id_pool_chk`` (``take_free_id``,
``release_taken_id``, ``available_iff_free``), ``akm_mem_ready_lists_chk``
(``pop_in_order``, ``push_unlisted_id``, ``nonempty_matches``,
``second_matches``) and ``akm_mem_port_chk`` (``read_release_answered``,
``write_release_answered``). The owner check is in
``rtl/mem/akm_mem_ids_sva.sv``, bound to ``akm_mem_port``. The list checker
keeps every list as a queue model, so its places are the model's positions,
and it also checks ``head_at_place``, ``tail_at_place`` and ``link_to_next``
against a copy of the links taken at the RAM's write port.

The shipped pools have 128 IDs and the lists serve 7 sources. Four tasks
share the harness:

.. list-table::
   :header-rows: 1

   * - Task
     - IDs
     - Sources
     - What it holds
   * - ``entries4``
     - 4
     - 3
     - pool and lists
   * - ``entries8``
     - 8
     - 3
     - pool and lists
   * - ``entries4_sources7``
     - 4
     - 7
     - pool and lists
   * - ``pool128``
     - 128
     - 7
     - pool alone

In ``pool128`` (``POOL_ONLY``) the lists are left out, and a release may name
any ID that is in use and answered, in any cycle. That assumption is
``release_outstanding_id``, which the other tasks prove for the lists at
their sizes and which ``akm_mem_ready_lists_chk`` and ``akm_mem_port_chk``
check at full size in simulation. It is not proved at 128 IDs. The task proves ``take_free_id`` and ``available_iff_free`` with
the pool helpers for the shipped 128 IDs, so the one part that is not
symmetric in the IDs (the lowest free ID goes first) holds at full size.

The lists use an ID only as an index into the link RAM and as a value they
store, so renaming the IDs maps every run onto another run, and the tracked ID,
which the solver picks freely, stands for every ID. That symmetry does not
carry the list proof to 128 IDs, because the widths of the IDs, the list
counts and the link RAM addresses grow with the size. A fault that needs more
than eight IDs in one list, or that sits in a count or pointer at a width the
small build does not have, is not excluded. The lists are proved over every
order of answers for up to eight IDs over three sources and for up to four
IDs over all seven sources, and no more.

All four tasks are full proofs at induction depth 1 on bitwuzla, with the
times given under Results. The lists stop at these sizes because the next ones
did not close. With the lists alone at 8 IDs and 7 sources (the pool left out
and a take assumed free), the induction step had not finished after 6 minutes
of wall clock at a load of 30 to 50, when we stopped it, with the helpers as
above or with one popcount of all answered IDs against the sum of the list
lengths in place of one per list. Yices had not finished the 8-ID step at 3
sources after 90 s of processor time. Without ``memory_map``, bitwuzla did not
finish that step within 600 s of wall clock on the loaded machine, and yices
had not finished it when we stopped it after seven minutes. A try at 16 IDs
(bitwuzla, ``memory_map``) had not finished after 4 minutes of processor
time, when we stopped it.

To see that the proof can fail, we ran the 4-ID harness as a bounded run
(``mode bmc``, depth 12) on copies of the pool and the lists with one
deliberate test bug each, outside the repository.

.. list-table:: Deliberate test bugs in copies of the ID path
   :header-rows: 1

   * - Change
     - Bounded run
   * - ``akm_mem_ready_lists``: the link read at a pop takes the head's
       link, not the second ID's
     - ``second_at_place`` (a helper) fails at step 6
   * - ``akm_mem_id_pool``: ``refill`` only on a take
     - ``available_iff_free`` fails at step 6
   * - ``akm_mem_ready_lists``: ``link_write`` only for a list of two or more
     - ``link_to_next`` (a helper) fails at step 4

The last change does not alter what the lists hand out. The link behind a
list's only ID is never read, because the second ID of a list sits in flops,
so this is an equivalent change that only the stricter helper sees. The same
change in simulation (``make test SUITE=dv/unit/mem TESTS=random`` on a copy
of the tree) stops all three seeds on ``link_to_next`` of the list checker.
``id_exhaust`` and ``saturate`` pass with it, and we did not look into why.

The pool bug (``refill`` only on a take) was also run against ``pool128``. A
bounded run of depth 12 finds nothing, because the offer only runs dry after
all 128 IDs are taken, but the proof fails ``available_iff_free`` in the
induction step.

Device ingress write tracking
-----------------------------

``akm_ingress_wtrack`` takes its sizes from ``akm_pkg`` (32 slots, 6-bit IDs),
so it runs at full size with a constrained source. The source uses 4 IDs,
bursts of one to four beats and at most four bursts in flight, counting the
Bs in the output queue. A source model counts the beats owed per slot and
acknowledges no more than that, from any bank or as a dropped beat, in any
cycle.

The harness tracks one burst, which the solver picks at its AW with the free
input ``tracked_pick``, so every burst of every run can be the tracked one. At
the pick the harness notes how many bursts of the same ID still wait for their
B and counts that number down with every B of the ID. The tracked B is the B of
the ID that comes when the count is zero. Because nothing counts bursts since
reset, no run length has to be assumed.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``b_has_burst``
     - No B for an ID without a burst of that ID outstanding, for every ID.
   * - ``b_in_order``
     - The tracked B comes after the last beat of the tracked burst.
   * - ``b_resp_matches``
     - It carries that burst's response (DECERR, else SLVERR after an error
       beat, else OKAY).
   * - ``b_not_idle``
     - While the tracked burst has all its beats and no earlier burst of its
       ID is left, BVALID is high from the second cycle on.
   * - ``b_within_bound``
     - Its B leaves before it has waited (bursts in flight + 3) cycles with
       BREADY high.
   * - ``alloc_free_slot``, ``alloc_lowest_slot``
     - A slot is never handed out with beats owed, and it is the lowest free
       one (every slot below it is used).

``b_in_order`` and ``b_resp_matches`` together mean that every burst gets
exactly one B, in AW order per ID. Each ID counts its AWs and its Bs in the
harness, and every used slot and every queued B notes the AW number of its
burst in a ghost register. The place of a burst in the order of its ID is its
AW number less the Bs of the ID so far. The task is a full proof at induction
depth 1 with these helpers, each of which looks at one slot, one link, one
queue word or one pair of slots:

- Every burst in flight is a used slot or a B in the output queue, in total
  and per ID. Slots the source cannot reach are free, a used slot's
  ``remaining`` equals the beats owed, and a free slot owes nothing and has
  neither its head nor its tail flag set.
- A queued B sits at the place given by the queued Bs of its ID ahead of it.
  A used slot lies after them, before the end of its ID, and carries the head
  flag exactly at the first place after the queue and the tail flag exactly at
  the last place. ``id_tail`` names a used tail of the ID and ``id_busy``
  marks the IDs with a used slot.
- The link of every used slot but a tail names a used slot of the same ID
  with the next AW number, and no two used slots of one ID hold the same
  number.
- The tracked burst is at its AW number, in the queue or in its slot, with the
  tracked response and, in its slot, the tracked beats owed.
- The wait counter is zero unless the tracked burst is due. While it is due,
  the wait so far plus the cycles with BREADY high still needed is at most
  (slots reached + 1). From the queue the cycles still needed are its place
  there. From its slot they are the Bs already queued, plus one while the
  queue is empty, plus the slots between the pick pointer and its own. The
  pick goes round-robin over finished list heads, the tracked burst is one of
  them, so every pick ahead of it moves the pointer closer, and a pick is made
  in every cycle with room in the queue.

We tried larger counts, at a load of 35 to 50 on eight cores unless noted,
and stopped each try by hand. With eight bursts in flight the same harness
did not finish the induction step in 10 minutes of wall clock, with the
structure helpers alone (no tracked burst) not in 7 minutes, and with 2 IDs
and two-beat bursts not in 6 minutes. With six it had not finished after 7
minutes at a load of 25 to 30. At the full count (32 slots and 2 queued Bs,
with no limit on the source) the whole task ran 10 minutes on bitwuzla and 5
minutes on yices without a result, and the structure helpers alone 8 minutes.
Five was not tried. The helpers are written for any count, and the one that
changed most from the two-burst task is the wait measure, which now follows
the round-robin pointer. Four is therefore the largest count proved. A fault
that needs more than four bursts in flight at once, more than four IDs or
bursts longer than four beats is not excluded.

As a check that the properties can fail, a copy of the tracker with a
deliberate test bug (every new slot marked as its list head, also when it is
linked behind an older burst) was run with the same harness as a bounded run
of depth 10. The helper ``head_at_front`` fails at step 3, and with every
helper taken out, ``b_in_order`` and ``b_resp_matches`` fail at step 5.

The concurrent SVA version, ``rtl/ingress/akm_wtrack_sva.sv``, checks every
ID with the bound at 32 bursts in flight (35 cycles). It numbers every burst
at its AW and keeps completion and response per burst, because a slot can be
handed out again while the B of its previous burst still waits in the output
queue. It sees a burst as done one cycle after its last beat, still no later
than the earliest B. It also holds ``alloc_free_slot`` and
``alloc_lowest_slot``, the latter reading the tracker's ``used`` flags.
``akm_ingress_wtrack_chk`` adds the slot-level ``response_in_order``. The
helpers of this harness (AW numbers, places and the wait measure) have no
counterpart in simulation.

Migration commit
----------------

The harness builds the engine's copy side as ``akm_mig`` does: eight
``akm_mig_slot`` instances behind one ``akm_mig_lookup`` with four lanes, and
their commit, shootdown, drop, fault and frame-return ports on
``akm_mig_retire``. A slot has four lines and two copy buffers here, against
64 lines and 16 buffers in the shipped engine. The rest of the engine and its
neighbours are modelled in the harness:

- The copy path grants at most one copy read or copy write per cycle over all
  slots. A read reaches the bank query two cycles after its grant, as in
  ``akm_mig_copy``, and is dropped there when it was raced by a lane write or
  when a free input says that the write-back buffer holds its line.
- Memory answers the reads and writes it holds in any order, at most one
  answer per cycle over all slots, each with a free error bit. Table reads and
  frame takes are answered at any time after their grant, with a free remap
  entry, frame and error.
- Any idle slot can start in any cycle, with a free page, kind and frame. The
  pages are free 26-bit values, so two slots, or a slot and any lane, can name
  one page. Two pages, the size the requirements name, is one case of this.
- The flip slot's commit, shootdown and fault requests are free, and so are
  the remap unit's ready, done and error bits, except that a table write is
  done only after it was accepted. The epoch drain is free as well.
- A lane has at most one write of a line in flight, reported back by its
  ``wdone``, and two lanes never hold one line, because a line lives in one
  bank.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``commit_after_copy``
     - A slot commits only with every line copied and no lane write left.
   * - ``copy_after_source_writes``
     - A copy read is granted only when no lane write of its line is in
       flight.
   * - ``copy_read_raced_marked``, ``copy_read_sent_alone``
     - A copy read granted beside a lane write of its line is marked, and
       only unmarked reads with no lane write of their line leave the bank
       query for memory.
   * - ``no_write_lost``
     - A line is never copied while a lane write that went to the source
       alone is in flight, so that write is copied later.
   * - ``read_dest_copied``, ``write_both_copied``, ``write_source_uncopied``, ``hit_matches``
     - The lookup sends a read to the destination only for a copied line, a
       write to both copies only for a copied line, and a write to the source
       alone only for a line neither copied nor being copied. It hits exactly
       when a visible slot holds the page.
   * - ``commit_owned``, ``shoot_owned``, ``free_owned``
     - The one table write in flight belongs to the slot that waits for it,
       and the shootdown and frame return in flight belong to a slot in the
       matching state.

The task is a full proof at induction depth 2. The helpers, per slot, are
these:

- The state is a known one. Outside the copy and abort states every buffer is
  free, nothing is at memory and no lane write is in flight. Before the copy
  starts nothing is copied or busy, and while the slot commits no line is
  busy.
- ``outstanding`` equals the reads and writes at memory. A buffer is never
  free and full at once, a buffer with a read at memory is neither, and a
  read in the bank query holds a taken buffer that names its line.
- While copying, a line is busy exactly when a taken buffer or a write at
  memory holds it, no two of these hold one line, a copied line is not busy,
  and the next candidate line is neither copied nor busy.
- A lane write is never in flight beside a copy write of its line, and beside
  a copy read of its line only while that read is a raced one still in the
  bank query. The lane writes that went to the source alone are a subset of
  the lane writes in flight, which match the slot's ``lane_busy``.

For the retirement module the helpers state that the table write is out only
while a commit is busy and no longer sending, and that its slot numbers are in
range.

The same helpers are concurrent assertions in ``akm_mig_slot_chk``, for all 64
lines and 16 buffers of every slot, with the names used here. There they keep
their own record of the reads and writes at memory and of the raced reads
(one bit per buffer), where the harness uses its model of the copy path. The
ownership rules and the table-write helpers are in ``akm_mig_chk``, with
``write_done_after_write`` for the assumption on the remap unit. The
harness-only helpers that compare the harness model with the slot
(``lane_out_matches``, ``race_seen_matches``, ``raced_in_query``,
``query_first_held``, ``query_second_held``, ``query_stages_apart``) have no
counterpart in simulation.

To see that the proof can fail, we ran it on copies of ``akm_mig_slot`` with
one deliberate test bug each, outside the repository, both as the committed
proof and as a bounded run (the same harness in ``mode bmc``, depth 24). The
bugs are not switches in the design.

.. list-table:: Deliberate test bugs in copies of ``akm_mig_slot``
   :header-rows: 1

   * - Change
     - Proof
     - Bounded run
   * - ``commit_ready`` without ``lane_busy == '0``
     - fails, ``commit_after_copy`` in the induction step
     - no result: it found no failure up to step 15 and stopped at its
       2,400 s limit while checking step 16
   * - ``issue_req`` without ``!lane_busy[candidate_line]``
     - fails, ``copy_after_source_writes``
     - ``copy_after_source_writes`` fails at step 6
   * - ``issue_raced`` never set
     - fails, ``copy_read_raced_marked``
     - ``copy_read_raced_marked`` fails at step 7
   * - the next candidate may be a line already being copied
     - fails, ``candidate_fresh``
     - ``candidate_fresh`` (a helper) fails at step 8

The first bug needs a whole copy before the commit can go wrong, and the
shortest such run is longer than the bounded run reached. The proof itself
still fails on it, and only the induction step can fail there, since the
base case of depth 2 is too short for any commit.

In cover mode (the same harness in ``mode cover``, depth 24) slot 0 reaches
its shootdown state at step 23 (``commit_reached``), in 254 s of wall clock,
so the assumptions leave room for a whole operation from reset.

Flip fence
----------

While a flip runs, a device read that misses and a device write that misses
or finds its line shared must not pass a bank on the flip's page. The rule
sits in two places of the bank pipeline. S2 compares the op's page with
``fence_page`` while ``fence_valid`` is up and registers the match
(``akm_bank_stages``), and S3 parks a matched op instead of deciding it
(``akm_bank_decide``). The lanes have no fence check of their own, because
every device access reaches the bank pipeline. The harness therefore holds
one bank's ``akm_bank_stages`` and ``akm_bank_decide`` (with
``akm_bank_decide_op``, ``akm_bank_lookup``, ``akm_bank_fwd`` and
``akm_bank_tags``), wired as in ``akm_bank_pipe``, in the reduced
configuration (64 sets).

Everything around them is a free input in every cycle: the op that enters S1
(its kind, opcode, line, tenant and flags), the fence, every tracker entry
and match, the replay queue and park array state and payloads, the
write-back buffer, the data stage conflict and the flip request register.
The tag array contents are left to the design, so the solver can start from
any contents. The only assumption is that an op carrying a failed flip is a
host RdShared, RdOwn or WrLine, because only host requests come back from
the park array. ``failed_park_is_host`` checks that in simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``fenced_device_miss_waits``
     - An op in S3 whose page matched the fence in the cycle before (its S2
       cycle), and that is a device read that misses or a device write that
       misses or hits an S line, waits. It finishes nothing, takes no tracker
       or buffer entry, touches no data RAM and sends no response.
   * - ``fenced_wait_is_flip``
     - When nothing else holds such an op (it is not a replay, no older
       request to its line waits, and neither a tracker nor the data stage
       holds it), it waits for the flip, so the wake releases it.

Hit and shared are as S3 sees the line, which is what the specification
means by a miss. The helpers state that the S3 fence flag is the fence of the
previous cycle compared with the page of the op now in S3, and that the
stage registers carry a failed flip only on host requests. The task is a
full proof at induction depth 2.

Ops that passed S2 before the fence rose, device hits on E and M lines,
fills, host evictions and probes are allowed to go on by the specification
and are outside the property. The concurrent version,
``fenced_device_miss_waits`` in ``rtl/bank/akm_bank_fence_sva.sv``, is bound
to every ``akm_bank_pipe`` and listed in ``rtl/bank/bank_chk.f``.

The ``prove`` task takes the fence as a free input, so it holds for any fence
the banks can see. The ``flip`` task drives the same bank stages from the
migration engine's flip slot (``akm_mig_flip``), wired as in ``akm_mig``:
``fence_valid`` comes from the slot and ``fence_page`` is its ``page``. Every
input of the flip slot is free in every cycle (bank and control requests,
copy slot pages, tokens, table, drain, commit, shootdown and fault answers),
so the copy slots, ``akm_mig_start`` and the remap unit are not needed. The
properties of this task speak of the flip as its start and wake pulses show
it. A flip is open from the cycle after its start up to the cycle before its
wake.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``flip_fence_up``
     - The fence is up exactly while a flip is open.
   * - ``flip_start_closed``, ``flip_wake_open``
     - A flip starts only while none is open, and every wake ends an open one.
   * - ``flip_device_miss_waits``
     - A device read that misses, or a device write that misses or hits an S
       line, whose S2 cycle lay inside an open flip of its page, waits in S3
       as above.

The helpers state that the flip slot's state is a known one, that a flip is
open exactly while the slot is busy, and that an open flip in the S2 cycle
means the fence was up then. The task is a full proof at induction depth 2,
at the full flip slot (16 tenant entries and control's, eight copy slot pages,
four bank requests) and one bank in the reduced configuration. The other
three banks see the same two wires and have the same stages, so one bank
stands for all of them. ``rtl/top/akm_flip_fence_sva.sv`` holds the same
properties, bound to ``akm_top``, where they read the flip slot's start, wake
and page and the S3 op of all four banks. The three helpers have no
counterpart in simulation. The top-level flip tests ``flip_random`` (seeds 1
and 2), ``flip_busy_dev_traffic`` and ``flip_host_dev_page`` passed with the
checker bound. Whether those runs reached a device miss under an open flip
was not measured, because the checker has no cover property.

The same kind of check was run on copies of the bank files, as bounded runs
of depth 5. A device read that misses no longer parks
(``fence_park = 1'b0`` for ``OP_DEV_RD``): ``fenced_wait_is_flip`` fails at
step 4, and with that property and the helpers taken out,
``fenced_device_miss_waits`` fails at step 4. The S2 compare takes the page of
the op in S1: the helper ``fence_match_held`` fails at step 3, and without the
helpers ``fenced_device_miss_waits`` fails at step 4. A replayed op skips the
fence: ``fenced_device_miss_waits`` fails at step 4. In cover mode the harness
reaches a fenced device miss in S3 at step 4.

For the ``flip`` task, a copy of ``akm_mig_flip`` with a deliberate test bug
lowers the fence in the whole shootdown state instead of at its grant. With
``flip_fence_up`` and the helper ``flip_open_before`` taken out of a copy of
the harness, the proof fails ``flip_device_miss_waits`` in the induction
step. A bounded run of depth 8 on the same copies finds no failure, because
the shortest run from reset to a shootdown is longer than that.
In cover mode (the ``flip`` task in ``mode cover``, depth 14, outside ``make
formal``) the harness reaches a device miss in S3 under an open flip of its
page (``flipped_miss_reached``) at step 5, in 93 s of wall clock, so the
assumptions leave room for the case the property is about.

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
   * - ``request_entry_free``, ``slots_match``
     - A credited request with a known opcode always finds a free entry, and
       ``slots_used`` counts the used entries.
   * - ``write_credits_bound``
     - Write-data credits out plus stored beats never exceed 16.
   * - ``write_beat_has_credit``
     - A credited WRITE beat is never refused for lack of a credit.

All of them are proved. The helpers of the ``prove`` task equate the unit's credit counters with
the host model and the request count with the bank queue contents. They also
keep the host model's counts within the counter ranges and state that a credit
pulse of the last cycle is already with the host, which makes the proof
inductive at depth 1 (the task keeps depth 8).

The entry-level checks are proved by the ``entries`` task at induction depth
1. Every used entry notes, in ghost registers of the harness, the bank queue
and the queue word it was written to. The helpers state that every held word
of a bank queue names a used entry that points back at that word
(``word_names_entry``) and that each queue's write pointer is its read pointer
plus its count (``queue_pointers``). Two held words can then never name one
entry, because the entry points at only one of them, so the solver never has
to count entries against words. The popcount of the used entries against
``slots_used`` (``slots_match``) is inductive with these, since an issued entry
is the head word's used entry and a new entry is a free one.
``request_entry_free``, ``request_credits_bound`` (which counts the used
entries with ``$countones``), ``queue_pointers`` and ``word_names_entry`` are
in the rx SVA file, which keeps its own ghost queue and word per entry.

The write-data checks are proved by the ``slots`` task at induction depth 1.
It builds on the ``entries`` task. The four entry helpers
(``request_entry_free``, ``slots_match``, ``queue_pointers`` and
``word_names_entry``) are assumptions there, under the suffix ``_proved``,
because the ``entries`` task has already proved them for every reachable state
of the same harness with the same assumptions. Taking them as given removes
no reachable state, so the chain is sound. It only runs one way, since the
``entries`` task uses nothing from the write data. The write-data helpers are
these:

- Every held word of the wait queue names a used write without data that
  notes that word as its own in a ghost register (``wait_word_names_write``),
  and the wait queue pointers match its count (``wait_pointers``). This is the
  same link from words to entries as in the ``entries`` task.
- The wait queue count equals the popcount of the used writes without data
  (``waiting_matches``), and ``wdat_stored`` equals the popcount of the used
  writes with data (``stored_matches``). A step changes at most three entries
  (the new one, the one whose beat arrives and the one that issues), and the
  helpers above say which bits they carry, so the solver never has to count
  entries against words.
- The host holds at most 16 write-data credits, and the credit pulses of the
  last two cycles are still unused (``host_wdat_in_range``,
  ``host_wdat_covers_seen``, ``host_wdat_covers_two``). A credit reaches the
  host the cycle after it leaves the unit, and a beat sent on it takes two
  more cycles through the link input registers, so the credits of the last
  two cycles cannot have come back yet.

Run alone with ``sby`` on a lightly loaded machine, the task passed in 37 s
of wall clock. The earlier tries, which proved all
queues and counts in one task, asked the solver to show that 16 used entries
cannot sit in 15 queue words, and none of them finished within ten minutes.
The popcount of one entry bit per state avoids that pigeonhole argument.

The proof holds at the full size of 16 entries and 16 data credits, for runs
of any length. A cover run of the same harness (``mode cover``, depth 40)
reaches a buffer with every entry used by a write whose beat is stored
(``buffer_full_reached``) at step 23, so the assumptions leave room for a
full buffer. That run took 747 s of wall clock on the loaded machine and is
not part of ``make formal``, which runs only proofs and bounded checks.

To see that the proof can fail, we ran it on copies of ``akm_host_req_in``
with one deliberate test bug each, outside the repository.

.. list-table:: Deliberate test bugs in copies of ``akm_host_req_in``
   :header-rows: 1

   * - Change
     - Proof
     - Bounded run (``mode bmc``)
   * - ``wdat_give`` with ``<=`` in place of ``<``
     - fails, ``write_credits_bound`` in the induction step
     - not run to the end. The first extra credit needs 17 credits out,
       about 19 steps, and the run was stopped at step 11 on the loaded
       machine
   * - ``wdat_stored`` counts down on every issue, not only on writes
     - fails, ``write_credits_bound`` in the induction step
     - ``write_credits_bound`` and ``stored_matches`` fail at step 6 (depth
       10)

The second bug, built into a copy of the tree and run with ``make test
SUITE=dv/unit/host TESTS=random``, stops three of the four seeds on
``stored_matches`` of the rx SVA file and the fourth on
``wdat_accept_has_room`` of ``akm_host_req_in_chk``.

The concurrent SVA versions are ``rtl/host/akm_host_credit_sva.sv`` (tx,
bound to ``akm_host_agent`` at the link pins) and
``rtl/host/akm_host_credit_rx_sva.sv`` (rx, bound to ``akm_host_req_in``).
The rx file also holds the write-data helpers ``wait_pointers``,
``wait_word_names_write``, ``stored_matches`` and ``write_credits_unused``,
the last one for ``host_wdat_covers_two`` and counted from the unit's pins.
``write_credits_unused`` is a rule for the host, so it stops after the first
refused beat, which the fault tests send on purpose.
``host_wdat_covers_seen`` and ``host_wdat_in_range`` speak of the harness's
host model alone and have no counterpart. ``akm_host_req_in_chk`` holds
``wait_queue_matches`` (``waiting_matches`` here) and ``wdat_buffer_bound``.
Snoop data beats are not modelled, because they use the space reserved by the
snoop and not the rx data credits.

Not covered
-----------

The commit proof runs at four lines and two buffers per slot, and its copy
path, memory, remap unit, flip slot and starts are models in the harness, not
``akm_mig_copy``, ``akm_mig_start`` and ``akm_mig_flip``. A fault that needs
more lines or buffers, or that sits in a count or index at a width the small
slot does not have, is not excluded, although the concurrent versions of its
helpers run at full size in every simulation. The fence proofs cover one
bank's S2 to S3 path, with the fence either free or driven by the flip slot.
Of the flip slot only the fence is proved, not its drains, table writes or
pending flips. The memory port
ID pool is proved at 128 IDs, and the ready lists at 8 IDs over 3 sources and
4 IDs over 7 sources, for the reasons given in their section. The ingress
write tracker is proved with at most four bursts in flight, against 32 slots
and two queued Bs. The tenant hold of the migration engine has no proof. The host agent is
proved unit by unit with its input registers modelled, not as the whole
``akm_host_agent``.
