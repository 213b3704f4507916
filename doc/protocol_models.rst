Protocol models
===============

The host-link coherence protocol and the bank pipeline that carries it are model-checked in Murphi with rumur. We keep two small models in ``model/``. The message model (``akm_msg.m``) follows the messages between one host agent and one home bank. The pipeline model (``akm_pipe.m``) follows one bank cycle by cycle, with its replay queue, MSHRs, write-back buffer and snoop filter. Both are written at the smallest size at which requests collide, and both run with ``make model``, which calls ``scripts/run_model.sh``. The run is not part of CI.

Each model keeps a ghost copy of the last value written to every line. Writes update it at the point where they are ordered, and every read and every held copy is compared with it. A message or event that the receiving state does not expect stops the run with an error.

Message model
-------------

The message model contains one host agent with its own cache (I, S, E, M, with silent drop of clean lines), one device requester, and one home. The home holds the bank state of each line (I, S, E, M and a dirty bit), a snoop filter with a single way shared by both lines, a write-back buffer, the snoop filter eviction tracker and the memory. The host-to-device response and data channels and the device-to-host response, data and snoop channels are in-order queues with credits. A line holds two halves, so a WrLine can carry a partial mask, and each half takes one of two values.

Line 0 takes every request. Line 1 only competes for the snoop filter way: the host reads it, drops it silently or with CleanEvict, and never writes it, and the device never touches it. Requests to one line therefore evict the other line's entry, and line 0 is evicted for line 1.

The model covers these crossings:

* BISnpInv or BISnpData against a DirtyEvict and against a CleanEvict of the same line
* a snoop against a RdOwn sent from S
* a snoop filter eviction against a host write-back
* a host request to a line with a device miss in flight
* a partial WrLine over a bank-dirty line
* a host RdOwn over a bank-dirty line

.. list-table:: Message model checks
   :header-rows: 1

   * - Check
     - How it is checked
   * - A line is never writable on both sides
     - invariants: host E or M implies bank I, bank E or M implies host I
   * - Every read returns the last write
     - every GO data beat and device read is compared with the ghost, and so is every held host or bank copy (invariants)
   * - The snoop filter covers the host
     - invariant: host S implies an entry, host E or M implies an exclusive entry, and the set never overflows
   * - Per-line order and expected messages
     - a response that does not match the requester's outstanding request, a GoAck without a held grant, a snoop response or snoop data without a snoop, or a response sent without reserved space is an error
   * - Deadlock freedom
     - rumur's deadlock check, and the liveness property that a state with every channel empty and every transaction finished can be reached from every reachable state

Pipeline model
--------------

The pipeline model advances the bank one clock at a time through arbitration, tag and snoop filter read, and decide. Requests come from one AXI port with a single ID, from the host (RdOwn), and from a probe source that flushes a line. The bank has one set with one way, two MSHRs that each take one merged request, a replay queue of three entries (two shared by the port and the host, one kept for probes), a write-back buffer with one entry per line that is kept until its B returns, a snoop filter with one way, and the eviction tracker. Memory reads, memory writes and their B, GO with its GoAck, and snoop responses are events that can fall between any two clocks.

Line 0 takes port reads and writes, host ownership and stores, and the probe. Line 1 only takes host RdOwn, so that it competes for the snoop filter way and the MSHRs.

.. list-table:: Pipeline model checks
   :header-rows: 1

   * - Check
     - How it is checked
   * - Ownership
     - invariant: the bank never holds a line that the host holds or has been granted
   * - Data
     - every read, fill and GO is compared with the ghost, and so are the bank and host copies (invariants)
   * - Same-ID write order
     - every port write carries a sequence bit per line, and a write that is performed or merged out of turn is an error
   * - Replay share
     - invariant: port and host entries never take the probe entry
   * - Deadlock freedom
     - rumur's deadlock check

Rules decided while modelling
-----------------------------

The plan leaves the points below open. The models fix them as follows, and the specification must state them.

#. A device read snoops the host (BISnpData) only when the snoop filter lists the host exclusive. A device write sends BISnpInv when the filter lists the host in either state.
#. A host RdShared is always answered with GO_S.
#. The host sends WrLine only for a line it does not hold. The home still back-invalidates a listed copy, because the snoop filter is conservative.
#. An accepted DirtyEvict goes to the write-back buffer and the bank does not allocate the line.
#. GO_ERR takes no GoAck and leaves the line free at once. The host drops any S copy it held and the snoop filter entry is left as it was.
#. A snoop to a line whose DirtyEvict is pending is answered with RspI and the dirty data, for BISnpData as well as BISnpInv.
#. After a dirty BISnpData response the bank holds the line dirty, in S when the host answered RspS and in M when it answered RspI.
#. Every data beat from the host names its line and whether it is write data or snoop data. The home takes every beat off the channel at once into a per-line buffer, so write data for a request that is replaying never blocks snoop data behind it.
#. A snoop reserves one response slot and one snoop data slot before it is sent, and a GO reserves one response slot for its GoAck. Write data has its own pool.
#. The home runs one transaction per line at a time. Between a host request and a device request to one line the order is free.
#. Decide uses the tag and snoop filter state as written by the request one stage ahead, so a request read in the tag stage sees that update through a bypass.
#. A host request takes its snoop filter entry at decide, together with its MSHR (counterexample M1).
#. A miss whose snoop comes back clean looks up the write-back buffer again before it reads memory (counterexample M2).
#. A replay entry keeps its place in the queue, and still counts as pending for its line, from its re-issue until it decides again (counterexample M3).
#. When a replay retires, the next waiting entry of its line is woken. Any other wake-up event (fill, GoAck, snoop response, tracker end, B) wakes the oldest waiting entry of every line, because a request can wait on another line's victim, MSHR or snoop filter way.
#. A port or host request reserves a shared replay entry when it is arbitrated and releases it at decide if it does not replay. A probe uses its own entry.
#. A miss chooses and evicts its victim at decide and reserves the way for its fill. A miss that finds no victim (the way waits for a fill, or the victim is dirty and its line's write-back has been issued) replays.
#. A write into the write-back buffer replaces the data of an entry that has not been issued. If the entry has been issued, the request waits for the B, and an eviction's snoop data waits in its tracker.
#. One request merges into an MSHR. A host request never merges.
#. The arbiter never idles while a source is ready. Its choice among ready sources is free.

Counterexamples
---------------

Each counterexample below was found by the pipeline model while it was being written, and each needs a directed test in the RTL testbench. M1 and M2 came from the model as first written. M3 came from a variant in which a replay entry leaves the queue when it is re-issued, which is one way to read the plan's replay rule. The message model found no counterexample.

M1, snoop filter entry taken at grant
  The host sends RdOwn X. X misses and takes an MSHR. The host sends RdOwn Y before the fill of X returns. Y also sees a free snoop filter way, because X's entry is written only at its grant. Both fills return and both lines are granted, so the one-way set holds two entries. Fixed by rule 12.

M2, clean snoop response fills from memory
  The device writes X, so the bank holds X modified. The host sends RdOwn X. The dirty copy moves to the write-back buffer and the host gets GO_E, then GoAck. The device reads X. The read misses, finds the host listed, sends BISnpInv and gets a clean RspI. The fill then reads memory while the write-back buffer still holds the newer data, and the read returns stale data. Fixed by rule 13.

M3, replay leaves the queue too early
  The device reads Y, which misses and reserves the only way for its fill. Write W1 to X finds no victim and replays. W2 to X, with the same ID, enters the pipeline. The fill of Y wakes W1, which is re-issued and leaves the queue. W2 reaches decide one cycle ahead of W1, finds no replay pending for X, and is performed first. Fixed by rule 14. This is the case of design review finding 2 with a fill as the wake-up event in place of the GoAck.

We also ran copies of the models with deliberate faults, kept outside the repository, to see that the checks can fail. The message model fails when RdOwn drops a dirty bank copy, when a partial WrLine merges with memory instead of the bank copy, when the eviction victim may hold a grant, and when a DirtyEvict is always written. The final pipeline model fails when any one of the fixes for M1, M2 and M3 is taken out.

Results
-------

The figures below come from ``scripts/run_model.sh`` (the ``make model`` target), which runs each verifier with two threads and a limit of five minutes. The pipeline model takes close to four minutes, which is inside the limit but over the two minutes we aim for.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``akm_msg.m``
     - 558,964
     - 2,697,900
     - 22 s
     - no error, liveness proved
   * - ``akm_pipe.m``
     - 11,237,216
     - 45,914,120
     - 225 s
     - no error

What the models leave out
-------------------------

Both models were cut until they ran in under five minutes. The cuts leave these cases unchecked:

* Line 1 of the message model is never written, takes no WrLine and no device request, and is never evicted from the bank.
* In the message model the device has one request in flight, host stores write the whole line, WrLine masks cover the low half or the whole line (the high half is the same case), and the request channel is modelled as one parked request per line. The home takes every request off its channel at once, so the channel adds no order beyond that.
* A memory write in the message model completes in one step. The pipeline model issues it and waits for its B.
* The pipeline model has no RdShared, WrLine, DirtyEvict, CleanEvict or silent drop, no BISnpData (a device read of a host-held line sends BISnpInv), and no GO_ERR or memory error. Line 1 takes only host RdOwn, the port has one request queued at a time, and the probe source sends one flush per run.
* The pipeline model applies data-array and write-back buffer updates at decide. Every data-array write passes the pipeline in order, so this does not change the order of effects, but the data stage itself is not modelled.
* The pipeline model checks progress only with rumur's deadlock check. Its liveness property was dropped because proving it at this size took far longer than five minutes. A development run of an earlier version without the probe source, with the liveness property, explored 1,329,033 states without error.
* Neither model contains bias flips, parking for page operations, migration, tenants and their limits, more than one host port, resets, or sets with more than one way.
