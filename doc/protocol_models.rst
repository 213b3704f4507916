Protocol models
===============

The host-link coherence protocol and the bank pipeline that carries it are model-checked in Murphi with rumur. So are the ownership-and-migration protocol below the banks and the bias flips. We keep four small models in ``model/``. The message model (``akm_msg.m``) follows the messages between one host agent and one home bank. The pipeline model (``akm_pipe.m``) follows one bank cycle by cycle, with its replay queue, MSHRs, write-back buffer and snoop filter. The migration model (``akm_mig.m``) follows one page operation through a lane, a bank's write-back buffer and a memory that reorders accesses. The bias flip model (``akm_flip.m``) follows one page through its bias flips, with the host, the device, the bank, the flip slot and the probe engine. All four are written at the smallest size at which requests collide, and all four run with ``make model``, which calls ``scripts/run_model.sh``. The run is not part of CI.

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

Migration model
---------------

The migration model runs one page operation below the cache. A promotion copies the page from its DDR5 home into frame F, and a demotion copies it from F back to its home. Around the migration engine the model has one lane with its translation buffer, the remap unit with the page's remap cache entry, one walk and the table write, the write-back buffer and fills of one bank, and a memory that holds the page's DDR5 lines, the lines of F and the page's remap entry. The page has two lines, and both belong to the one bank and its lane. The rules follow the tiering contract of the microarchitecture (section Tiering), the order at a shootdown of the lane (section Lanes and remap cache) and the Migration and Frames sections of the specification.

Each rule is one event of that contract. A request enters the lane's route stage in one step, which takes the translation buffer entry, the migration answer and the epoch colour of its lookup cycle. It leaves the route stage in a later step, either issued to memory or parked, so every event of the engine can fall between the lookup and its answer. The model thus allows more than one cycle's events in that gap, and a trace that needs them would not be a real case. Each counterexample below fits in one cycle. The memory performs the accesses in flight in any order and answers each one in a later step. A read can therefore pass a write to the same line, and a walk can return after the commit. Copy reads, copy writes and the remap table write may fail. Once F is freed, another page writes each line of F.

The bank is modelled below its cache. Device writes, host writes and host dirty write-backs all reach memory as the write-back buffer entry of their line, so they are one event here, and any of them can arrive while the line's copy is in flight. A newer write replaces the data of an entry that has not been sent to the lane, and the entry is kept until its answer comes back. A fill is sent only while its line has no entry, because the bank fills from the buffer otherwise, and a line never has a fill and a write in the lane at once.

For example, a promotion can run like this. The engine queries the write-back buffer for line 0, which is empty, and marks the copy of line 0 in flight in the same step. A host dirty write-back of line 0 then enters the buffer and the lane, gets ``write_wait`` and parks. The copy read and write of line 0 finish, the line counts as copied, and the wake sends the parked write back through the lane, where it now gets ``write_both``. Line 1 is copied the same way, the engine writes the remap entry and shoots the page down after its ``B``, and the invariants check at every step that the DDR5 home, the copied lines of F and, after the commit, the new home hold each line's last write.

.. list-table:: Migration model checks
   :header-rows: 1

   * - Check
     - How it is checked
   * - Every read returns the last write
     - The ghost holds the data of the last write whose answer reached the bank. Every fill is compared with it when its answer reaches the bank, and a fill that returns a location that does not hold the page's data is an error.
   * - The source stays complete
     - invariant: while the page is in flight, the source holds the last write of every line that has no write in memory
   * - Copied lines are complete
     - invariant: while the page is in flight, the destination holds the last write of every copied line that has no write in memory
   * - The commit is complete
     - when the shootdown is accepted, the new home holds the last write of every line
   * - The home is complete
     - invariant: once the page has left the in-flight table, the home that its remap entry names holds the last write of every line that has no write in memory
   * - Frame ownership
     - A lane access or copy that is routed to F or reaches F while the page does not own F is an error. Invariants: the remap entry, the remap cache entry and the translation buffer name F only while the page owns it, and the outcome (commit or abort) matches the remap entry.
   * - Order
     - An access issued to a memory line while another access to that line is in flight, one of the two a write, is an error. Lane accesses, copies and the other page's writes to F count together. A walk read and a table write in memory together are an error too.
   * - Expected events
     - a ``wdone`` without the line's write bit, a second write bit for one line, a write or fill answer without its bank request, and a ``write_both`` with the same home and destination are errors
   * - Progress
     - rumur's deadlock check, and the liveness property that from every reachable state a state can be reached in which the operation has ended and every write has completed

Rules decided for page operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The contract leaves the points below open. The model fixes them as follows, and the specification must state them.

#. A write whose ``write_wait`` answer has not yet parked it when ``wake`` pulses is woken too. In cycle terms, ``wake`` pulses in the cycle after its event, when the answers to the lookups of the event's cycle arrive, and a write whose ``write_wait`` answer arrives in a wake cycle goes back through translation instead of parking (counterexample W1).
#. ``epoch_busy[e]`` counts a request from its lookup cycle, the route stage included, and the engine flips ``epoch`` in the cycle it removes the page from its table (counterexample E1).
#. A frame is freed only after the old colour has drained in every lane and every copy read and copy write of the operation has been answered (counterexample F1).
#. After an abort, a copy read or write still in memory is dropped when it answers, and no copy write is issued. A query whose answer has not come back is dropped.
#. A copy read left over from an abort may still be in memory when a lane write to the same source line is issued, because the abort no longer parks that write. Its data is dropped, so the order of the two does not matter, and the one-access-per-line rule of the specification (Memory ports) must allow this case (counterexample O1).
#. An operation keeps its slot until every write bit of the slot is clear, so that a late ``wdone`` never reaches the next operation in the slot.
#. When a query comes back busy, the engine queries the line again later. The model leaves the time free.
#. From the cycle the remap unit accepts a table write until its ``B``, no walk of that table line is issued. The write goes to memory once no walk of the line has a read out.
#. A table write that fails leaves the entry unchanged, so its abort sends no shootdown. A copy write that fails may have changed the destination, and the model writes it.
#. ``wdone`` pulses in the cycle the write's answer goes to the bank.
#. ``epoch`` is flipped only to free a frame, that is at a promotion's abort and at a demotion's commit.

Counterexamples
~~~~~~~~~~~~~~~

The model as first written found O1. W1, E1 and F1 came from copies of the model that follow another reading of the contract, and each is a case that the unit and top-level testbenches must cover. In each case F is the frame of the operation.

W1, write_wait answer crosses the wake
  The page is in F, and a demotion starts. The engine queries line 0, so its copy is in flight. A device write-back of line 0 moves to the lane's route stage in cycle *c*, and its lookup answer in cycle *c* + 1 is ``write_wait``. In cycle *c* the copy read of line 1 returns an error, the operation aborts and ``wake`` pulses while nothing is parked. In cycle *c* + 1 the write parks, and no wake follows because the operation is gone. The write-back never completes, and the bank's line hangs. The model found this with both lines, each holding a parked write. A write looked up in the cycle of a commit's shootdown, which gets ``write_wait`` because every line is copied, hangs the same way, and a copy of the model without copy and table errors found that case too. Test: abort an operation, and separately commit one, in the cycle a write of the page is looked up, and check that the write completes and reaches the home. Fix: rule 1.

E1, route stage not counted in the drain
  A promotion has copied line 0 into F. A fill of line 0 moves to the route stage and gets ``read_dest``. In the same cycle the copy read of line 1 returns an error, the engine aborts and flips ``epoch``. If ``epoch_busy`` counts the fill only once it has left the route stage, the old colour reads as drained, F is freed, and the fill reads F after the allocator has handed it on. Test: inject a copy read error on one line while a ``read_dest`` fill of a copied line is in the lane's route stage, give F to another page at once, and check that no access of the first page reaches F. Fix: rule 2.

F1, the engine's own copy outlives the drain
  A promotion issues the copy reads of lines 0 and 1. Line 0's read returns and its copy write to F is issued, and the HBM model holds it. Line 1's read returns an error and the operation aborts. No lane access of the page is in flight, so the old colour drains at once, and if the engine waits only for ``epoch_busy`` it frees F while the copy write to line 0 of F is still in memory. The write lands after another page's promotion into F has written that line. The specification (Migration) says that every access routed to the frame must complete first, but the contract's drain covers lane accesses only. Test: hold a copy write to F in the HBM model, fail another line's copy read, promote another page into F and check its data. Fix: rule 3.

O1, copy read left over from an abort
  A promotion queries line 1 while its write-back buffer entry is empty and issues the copy read of line 1. A device write-back of line 1 then enters the lane. Line 0's copy read fails and the operation aborts. The write's lookup no longer hits, so it is issued to line 1 of the DDR5 home while the copy read of that line is still in memory. The data is right, because the copy read's result is dropped, but two accesses to one memory line are in flight, which the specification (Memory ports) forbids. Test: hold a copy read in the DDR5 model, abort the operation with an error on another line's copy read and write the held line. The memory model must either accept this pair or the engine must hold such writes back. Fix: rule 5, or an abort that keeps answering ``write_wait`` for lines whose copy read is in memory.

We also ran copies of the model with deliberate faults, kept outside the repository, to see that its checks can fail. These are test faults, not design options. Every run below used the model of the final version with the one change named in the first column.

.. list-table:: Deliberate faults in copies of the migration model
   :header-rows: 1

   * - Fault
     - Result
   * - copy reads without the write-back buffer query
     - order error, and with the order check taken out, the destination invariant fails
   * - copy marked in flight only when the query answer comes back
     - order error, and without the order check the destination invariant fails
   * - no ``write_wait`` for a line whose copy is in flight
     - order error, and without the order check the destination invariant fails
   * - a copied line written to the home only, no ``write_both``
     - destination invariant fails
   * - commit without waiting for the write bits
     - commit check fails
   * - remap table write issued while a walk has a read out
     - order error between the walk and the table write
   * - lane lookups in flight not marked at a shootdown
     - translation invariant fails (an old answer names F after a demotion)
   * - frame freed without the epoch drain
     - access routed to a freed frame
   * - ``epoch_busy`` counting only accesses that left the route stage
     - access routed to a freed frame (E1)
   * - frame freed without waiting for the engine's own copies
     - copy reaches a freed frame (F1)
   * - ``wake`` re-translating parked writes only
     - deadlock (W1)
   * - the same, with copy and table errors taken out
     - deadlock after the commit (W1)
   * - copy reads left over from an abort counted by the order check
     - order error (O1)
   * - no wake at all, with a spare bit that toggles in every state so that the deadlock check cannot fire
     - liveness property fails

Three changes did not make the model fail. Walks in flight that are not marked at a shootdown, and a shootdown sent when the table write is accepted rather than after its ``B``, both pass, because under rule 8 no walk can read the old entry after the table write has been issued. A copy acknowledgement that sends no wake passes the progress check, because the commit's shootdown wakes every parked write later. The wake makes the write faster but is not needed for progress. These contract measures stay, because the model does not contain the remap unit's install buffer or a walk that merges several lookups, and it has only one operation.

Points found while reading the contract
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The points below came up while the model was written. The model does not check them, because they lie outside what it contains.

* The engine has one ``epoch`` bit for all eight operations. A second frame cannot be freed with a new flip while the first drain is still waiting, or the old colour may never drain. The engine must let one drain finish before it flips again, or free several frames with one drain.
* The lane's order at a shootdown says that a request that moves to the route stage after the shootdown cycle sees the new entry. A request whose translation buffer hit was read in the translate stage in the shootdown cycle moves to the route stage one cycle later, so the lane must not carry that hit across the shootdown.
* The specification does not say what happens to a bias flip of a page that is in flight, whether the flip comes from FLIP_CMD or from a host request to a device-biased page. The flip should wait until the operation has ended, so that the bias that a commit keeps is still current, and the specification should say so.
* Rule 9 assumes that a table write answered with an error did not change the entry. If the memory can apply a write and still answer SLVERR, an aborted promotion could leave the entry naming a frame that is then freed.

What the migration model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Bias flips are left out. A flip parks host requests and device misses at the bank and drains the losing side with probes, which needs the host and bank state of the other two models, so the flip model covers them instead. The part that a flip shares with a commit (table write, its ``B``, shootdown and the order against walks and lookups) is the same sequence of events as in this model, but it is checked here only for a commit.
* The page has two lines. A run with three lines found no error in the 12,330,000 states it explored before the five-minute limit stopped it, with 2,316,394 states still queued, so it is not a result.
* There is one operation, one lane and one bank. Several operations sharing the epoch, slot reuse and the wake and shootdown seen by four lanes at once are not checked.
* Lane accesses never fail, so ``write_both`` with one failed half is not checked. Walk errors are left out.
* The engine's read of the remap entry at the start, the frame-table writes, the allocator, tokens, quotas and candidates are not modelled. The operation starts once, at any point of the traffic.
* The bank does not cache, and host and device ownership are not modelled. The message and pipeline models check them.
* The translation buffer and the remap cache hold only this page, and either can drop it at any time. The lane's pending requests share one lookup.
* Reset is not modelled.
* The progress check proves that the end can always be reached. It does not prove that it is reached. A device that writes one line again as soon as each write-back completes can keep that line's query busy and hold the copy off, and the contract's guard against a stream of writes applies only once every line is copied.

Bias flip model
---------------

The bias flip model (``akm_flip.m``) follows one page through its bias flips above the cache. It contains one host agent with its own cache (I, S, E, M, with silent drop of clean lines), one device requester with one request at a time, and the home bank with its bank state, the bias bits of each line, a snoop filter entry per line, a write-back buffer and the memory. Around them sit the page's remap entry with its bias, the flip slot of the migration engine with its fence and wake, the bank's flip request register, and control's probe engine, which runs range flushes of the page and the flip drains one at a time. The rules follow the bias flip sections of the microarchitecture (Bias flips, and Page bias and flips in the cache bank) and of the specification (Tiering, Bias flips).

The page has two lines in one bank. Line 0 takes every host request, device reads and full-line device writes. Line 1 is only read shared by the host and dropped silently, so it meets line 0 in the flip, the drain, the flush and the wake. The bank can evict either line at any time, and the snoop filter can take either line back from the host with BISnpInv whenever nothing is in flight on it, as an eviction for another set would. The page starts host-biased or device-biased. Software asks for one flip in either direction in each run, and a host request asks for as many flips to host bias as it needs. Software starts a flush of line 0 while a flip reads the table and a host request to line 0 is parked in its replay entry, so that the flip's drain waits behind the flush, and may start another in a later flip.

Each step is one event at the home, as in the message model. A flip starts by raising the fence, reads the table, and either ends at once because the page already has the wanted bias or asks the probe engine for a drain. A drain probe waits for a transaction on its line that is not parked and stays out of the line's chain. To device bias it back-invalidates a host copy that the snoop filter lists and sends dirty data to the write-back buffer. In both directions it sets the bias bits of a bank copy. The flip then writes the table, and in a later step shoots the page down, drops the fence and wakes every parked op. Between the table write and the shootdown a fill may still see the old bias, as from a cached translation. Any table write may fail. The table then keeps the old bias, and the flip asks the probe engine for a second drain in the other direction, which takes the bias bits back and, after a failed flip to host bias, back-invalidates the host. The fence drops and the parked ops wake when that drain has finished. Under the fence, host RdShared and RdOwn park in their replay entry, and so do device reads that miss and device writes that miss or hit S. A host read that hits a line known device-biased asks for a flip and parks in its replay entry, and one whose fill says device-biased parks in its tracker and no longer holds the line. A host read that hits a line of unknown bias moves a dirty line to the write-back buffer, drops the bank copy and runs as a miss. A device request waits in the line's chain behind a host request parked in its replay entry. A flush probe writes back and invalidates the bank copy. Like a drain probe, it stays out of the line's chain and waits only for a transaction on its line, so it passes parked ops.

For example, a flip to device bias can run like this. The host holds line 0 modified. Software asks for the flip, the fence rises and a device write to line 0 misses and parks. The drain's BISnpInv takes line 0 back from the host with its dirty data, which goes to the write-back buffer, and the filter entry is removed. The flip writes the table and shoots the page down, and the wake lets the device write go on, now without a snoop. The write allocated the line without a fill, so its bias is unknown in the bank. A host RdShared of line 0 then moves the line to the write-back buffer and runs as a miss, learns from the lane that the page is device-biased, asks for a flip to host bias and parks in its tracker until that flip's wake.

.. list-table:: Bias flip model checks
   :header-rows: 1

   * - Check
     - How it is checked
   * - A line is never writable on both sides
     - invariants: host E or M implies bank I, bank E or M implies host I
   * - A device-biased page is not held by the host
     - invariant: while the table says device, the host holds no line of the page, has no GO on its way and no snoop filter entry lists it
   * - The bias bits are current
     - invariant: outside a flip, a bank copy whose bias is known carries the table's bias
   * - Every read returns the last write
     - every GO and device read is compared with the ghost, and so is every held host or bank copy (invariants)
   * - The snoop filter covers the host
     - invariant, as in the message model, including a GO on its way
   * - Expected messages
     - a response with no request, a GO for an eviction, Cmp for a read, GO_S for RdOwn, a GoAck with no grant held, a second snoop or response to a line, and a snoop answer with no snoop are errors
   * - Parking
     - invariant: a parked op exists only while a flip runs or a flip request is waiting
   * - Deadlock freedom
     - rumur's deadlock check, and the liveness property that from every reachable state a state can be reached in which every request has finished, no flip runs and the probe engine is idle

Rules decided for bias flips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The documents leave the points below open. The model fixes them as follows.

#. A host RdShared to a line that the snoop filter lists as exclusive is granted GO_S and the entry becomes shared, because the host sends RdShared only for a line it does not hold.
#. A device request waits behind a host request of its line that is parked in its replay entry, as the per-line chains of the bank say. The specification allows either order.
#. A host request that finds the bank's flip request register full parks without asking, and asks when it decides again after the next wake.
#. A line probe of a range flush stays out of the line's chain, as a flip probe does, and passes ops parked in their replay entries (counterexample D1).

Counterexample
~~~~~~~~~~~~~~

D1, range flush behind a parked op
  Software writes FLIP_CMD for page P to device bias, and the flip raises the fence and reads the table. A host RdShared of line 0 of P reaches the bank and parks in its replay entry. Before the flip asks for its drain, software writes FLUSH_CMD with a range that holds P. The probe engine is idle, so the flush starts first, and the drain, asked for later, waits behind it. The flush's line probe of line 0 is ordered behind the parked RdShared in the line's chain and waits for the wake. The wake needs the flip's commit, which needs the drain, which needs the flush to end. Nothing moves. The model reports this as a deadlock after about 60,000 states (the count at the first error varies a little between runs with two threads), in a trace where host reads of both lines and a device read of line 0 wait as well. A host request that parks on a hit of a known device-biased line closes the same loop without the fence, when its flip's drain queues behind a flush that is already running. This is design review finding R1. Fixed by rule 4. The bank tests ``flip_flush_fence`` and ``flip_flush_hit`` build both loops, and without the fix both stop on the cycle watchdog.

The model as first written let the flush start at any time and probe both lines. With rule 4 that version ran past five minutes, and so did one whose flush probed line 0 alone, after more than 10,000,000 states. The flush was therefore cut to the window in which D1 happens (see What the flip model leaves out). A copy of the cut model in which the flush probe again waits behind parked ops, run outside the repository, still reports D1 as a deadlock, after 15,074 states. Earlier, a copy of the first model whose flush never starts found no error in 3,680,202 states and proved the liveness property.

The failed table write came in after that. A version that let one table write fail per run, with a flag to say whether it had, ran past five minutes after 9,670,000 states, because the flag splits every later state in two. Letting every table write fail needs no flag. That version, still with CleanEvict of line 1, passed in 300 s with 5,246,226 states, right at the limit on a machine with a load of about 11, so we took CleanEvict of line 1 out. A copy of the final model in which a failed table write ends the flip at once, without the second drain, fails the invariant that a known bias of a bank copy is the page's bias, after 17,932 states.

We also ran copies of the flush-free model with deliberate faults, kept outside the repository, to see that the checks can fail. These are test faults, not design options.

.. list-table:: Deliberate faults in copies of the flip model
   :header-rows: 1

   * - Fault
     - Result
   * - a drain probe to device bias removes the filter entry without a snoop
     - invariant fails (the snoop filter covers the host)
   * - host requests do not park under the fence
     - invariant fails (a device-biased page is not held by the host), the case of design review finding 6
   * - the wake leaves host requests parked in their trackers
     - invariant fails (a parked op without a flip)
   * - a drain probe does not wait for the transaction on its line
     - error, GoAck with no grant held, because the probe took the line from a grant
   * - device reads that miss do not park under the fence
     - invariant fails (the bias bits are current), because the fill brings the old bias after the drain has passed the line

One change did not make the model fail. With device writes that never park under the fence the model explores 3,233,496 states without error. A device write in the model stores the whole line, so a write that misses allocates with its bias unknown, and a write that hits S still snoops a host that the filter lists. A partial write fills the line and learns the bias, and it is not in the model, so parking device writes stays.

What the flip model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* It has no replay queue, MSHRs or tenants, so replay room, ``probe_only``, the tenant hold and MSHR limits are not in it. Design review findings R2 to R4 come from reading those rules, not from the model.
* Each event at the home is atomic. The one-cycle delay of the fence compare in S2, an op that parks in the cycle of a wake, and the merge window that closes at the shootdown are not checked, and neither is the migration engine's exclusion of flips against promotions and demotions of the page.
* The host sends no WrLine, and line 1 is never written and takes no RdOwn. Host messages travel in one slot per line and kind, so the message model's channel order and credits are not checked here.
* There is one software flip per run and one bank. The flip's tokens and its wait for them are left out, so a flip may start at any time once asked for.
* Table writes may fail, but table reads do not, so a failed table read and its wake without a drain are not checked. A host request woken by a failed flip to host bias decides again and may ask for another flip. The GO_ERR that the specification gives it, and ``FLIP_ERR``, ``cmd_err`` and the wake bits, are not in the model. A software flip merges into a failed flip only up to its table write.
* To keep the run within five minutes with the failed table write in, the host drops line 1 only silently and sends CleanEvict for line 0 alone. A CleanEvict of line 1 meeting a flip is therefore not checked, although line 0 still sends one.
* A flush starts only while a flip reads the table and a host request to line 0 is parked in its replay entry, and it probes line 0 alone. A flush against plain traffic, a flush that meets only a parked device op or a flush of line 1, and a flush that waits behind a drain are not checked. A flush probe acts on its line as the bank's eviction does, which the model allows at any time, and the pipeline model checks a flush against traffic. A flush that walks ways, and invalidate, are left out.
* Reset is not modelled.

Results
-------

The figures below come from one ``make model`` run (``scripts/run_model.sh``), which runs each verifier with two threads and a limit of five minutes, on a machine with eight cores and a CI run beside it. All four models pass. An earlier run on a machine with a load of about 22 stopped the pipeline model at the limit after about 10,460,000 states, and the same model alone with the limit raised to 900 s then finished in 353 s, so the pipeline model is within the limit only on a machine that is not overloaded. The run that printed the flip model's deadlock D1 is described in its section. The flip model's row comes from a later run of that model alone (``MODELS=akm_flip scripts/run_model.sh``), after the failed table write was added, at a load of about 12 with a testbench build beside it. The other three models were not run again.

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
     - 14 s
     - no error, liveness proved
   * - ``akm_pipe.m``
     - 11,237,216
     - 45,914,120
     - 115 s
     - no error
   * - ``akm_mig.m``
     - 2,511,504
     - 12,206,474
     - 57 s
     - no error, liveness proved
   * - ``akm_flip.m``
     - 3,977,502
     - 22,606,774
     - 227 s
     - no error, liveness proved

What the models leave out
-------------------------

The message and pipeline models were cut until they ran in under five minutes. The cuts leave these cases unchecked:

* Line 1 of the message model is never written, takes no WrLine and no device request, and is never evicted from the bank.
* In the message model the device has one request in flight, host stores write the whole line, WrLine masks cover the low half or the whole line (the high half is the same case), and the request channel is modelled as one parked request per line. The home takes every request off its channel at once, so the channel adds no order beyond that.
* A memory write in the message model completes in one step. The pipeline model issues it and waits for its B.
* The pipeline model has no RdShared, WrLine, DirtyEvict, CleanEvict or silent drop, no BISnpData (a device read of a host-held line sends BISnpInv), and no GO_ERR or memory error. Line 1 takes only host RdOwn, the port has one request queued at a time, and the probe source sends one flush per run.
* The pipeline model applies data-array and write-back buffer updates at decide. Every data-array write passes the pipeline in order, so this does not change the order of effects, but the data stage itself is not modelled.
* The pipeline model checks progress only with rumur's deadlock check. Its liveness property was dropped because proving it at this size took far longer than five minutes. A development run of an earlier version without the probe source, with the liveness property, explored 1,329,033 states without error.
* Neither the message model nor the pipeline model contains bias flips, parking for page operations, migration, tenants and their limits, more than one host port, resets, or sets with more than one way. The migration model covers migration below the cache and the flip model covers bias flips above it, and their own cuts are listed in their sections.
