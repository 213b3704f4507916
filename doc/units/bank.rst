Cache bank
==========

Each bank (``akm_bank``) holds 1 MiB in 1,024 sets of 16 ways (64 sets in the
reduced build), the matching slice of the snoop filter, 128 MSHRs, a 32-entry
write-back buffer and a replay queue. It is the home of every line that hashes
to it, so every coherence decision for those lines is made here. The host agent
only carries messages.

Pipeline
--------

One op enters per cycle and every op takes the same five stages. There is no
stall anywhere in the pipeline. An op that cannot finish parks in the replay
queue and comes back later as a new op.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - Pick one op: GoAck, then snoop result, then a woken replay, then a new
       request from ``req``.
   * - S1
     - Read the tag and snoop-filter sets. Compare the line against the 132
       trackers and the 36 replay entries (flops). Read the replay payload and
       the fill data for a replay.
   * - S2
     - Compare 16 bank ways and 16 filter ways, choose victims, decide, write
       the tag and filter sets back, allocate or free trackers and buffer
       entries.
   * - S3
     - Read the data array (hit, victim, line to be written back).
   * - S4
     - Merge and write the data array, write the write-back buffer, push the
       grant, and register the device answer.

The tag and filter arrays are 1R1W. S2 writes the set it read, and the last
write is kept in flops, so the next op to the same set sees it although its
read was in flight. Tracker allocations and replay insertions from the previous
S2 are forwarded to the next op in the same way.

The data array is four single-port sub-banks (``akm_ram_sp``), one per group of
four ways. A write is a read in S3 and a write in S4, because the RAM has no
byte mask. To keep each sub-bank at one access per cycle, S0 leaves the slot
after a device write, a host WrLine or any replay free of data ops (GoAck and
snoop results may use it). Device writes and replays therefore run at one per
two cycles. Reads and host grants run at one per cycle.

Every tag entry holds the tag, MESI state, a dirty bit and the allocating
tenant. A set also holds 15 tree pseudo-LRU bits, which are updated on every
hit and fill. A victim is the lowest free way in the tenant's way mask, or else
the pseudo-LRU way within the mask (mask 0 means all ways). A filter entry
holds the tag, the host state (none, S or E) and a lock bit. A locked entry
belongs to a line with a tracker in flight and is never chosen as a filter
victim.

Trackers and order
------------------

Every transaction in flight on a line holds exactly one tracker, and a line
never has two. A tracker is a fill (miss), a grant waiting for GoAck, a snoop
for a device or host request, or a snoop-filter eviction.

A request whose line has a tracker, or already has requests in the replay
queue, is inserted in the replay queue behind the youngest request for that
line. Requests to one line form a chain, and an entry may issue only when the
entry before it is in the pipeline or gone. If the entry before it goes back
to wait, every entry behind it does too. This keeps per-line order across
replays (for example, two same-ID writes to a line held for GoAck stay in
order when the GoAck frees it).

The head of a chain waits for one of these events:

.. list-table::
   :header-rows: 1

   * - wait
     - woken by
   * - tracker
     - fill data for that tracker arriving, or the tracker being freed
   * - resource
     - any tracker freed, any buffer entry freed or written
   * - previous
     - the entry before it issuing or leaving

A request that misses takes a tracker and waits as the head of its chain. When
the fill arrives, the head replays with the fill data and finishes in that
pass (install and answer), and the requests behind it follow and hit. This is
how secondary misses are merged: a merged read is answered from the filled
line, and merged writes are applied in arrival order.

MSHRs, buffer and queues
------------------------

.. list-table::
   :header-rows: 1

   * - structure
     - size
     - notes
   * - tenant MSHRs
     - 128
     - misses, grants waiting for GoAck, snoops of device and host requests
   * - snoop-filter eviction trackers
     - 4
     - no tenant can take them
   * - replay queue
     - 36
     - 4 kept for probes; ``req.ready`` drops when the rest are taken
   * - write-back buffer
     - 32
     - one entry per line, kept until the write's B
   * - outstanding snoops
     - 4
     - also the depth of the snoop result queue
   * - grant queue
     - 4
     - a host op starts only with a slot free for its grant
   * - lane request queue
     - 4
     - fills and write-backs take turns

A tenant may take an MSHR only while it holds fewer than its maximum, and
either fewer than its minimum or while more MSHRs are free than all tenants'
unused reservations plus one. The total of unused reservations is a cycle old,
and at most one MSHR changes hands per cycle, so the extra one keeps the rule
exact. The checker recomputes the rule without the spare.

The write-back buffer takes dirty victims, the dirty copy of a host RdOwn,
DirtyEvict data, flushed lines and dirty snoop data. A buffer entry is claimed
in S2 and written in S4. A newer write to a line whose entry has not been sent
replaces its data. A newer write to a line whose entry has been sent waits
(resource wait) until its B returns. A read miss of a buffered line is filled
from the buffer, which is pinned until the fill is taken. A snoop that may
return dirty data (host listed as E) claims its entry when the snoop is sent,
so snoop data always has room.

Coherence
---------

The bank follows the host-link block outcomes of the specification. These
points were left to the bank:

* Dirty snoop data always goes to the write-back buffer, and the request that
  caused the snoop replays and fills from the buffer. A device read whose
  BISnpData returns dirty data therefore installs the line clean in S (the
  buffer writes memory), rather than dirty in S. Memory is not read.
* A snoop is a separate step. The request that needs it takes a tracker,
  the snoop is sent, and the request replays when the result has been
  processed. It then sees the new filter state.
* Host RdShared and RdOwn take their filter way at their first lookup, even on
  a bank miss, so a fill never has to evict a filter entry. A full filter set
  first evicts an unlocked victim with BISnpInv, and the request waits for that
  tracker.
* A DirtyEvict while the filter lists the host as S is answered with Cmp, its
  data is dropped, the entry is removed and FLT_HOST_UNEXPECTED is logged.
* A GoAck or snoop result with no matching tracker is dropped and logged as
  FLT_HOST_UNEXPECTED.
* A fill error answers SLVERR (device) or GO_ERR (host) to the request that
  owns the fill. Requests merged behind it replay and miss again.
* Page bias from the lane is not used. Every page is served as host-biased
  (the bias flip is not built yet).

Probes
------

A line probe is ordered with other requests to its line. A way probe acts on
its way at once if the way holds a valid line inside the flush range. A flush
of a dirty line claims a buffer entry and marks it, and ``stat.probe_done``
pulses when that entry's B returns. Every other probe reports when it passes
S2. A second flush of a line whose buffer entry is still marked waits.

Checks and tests
----------------

``akm_bank_chk`` and ``akm_bank_pipe_chk`` are bound to every bank. They check
that a line is never E or M in the bank while the filter lists the host, and
never host-exclusive while valid in the bank (on every set written in S2), the
tenant MSHR limits, one tracker per line, that every device request gets
exactly one answer, that no never-refused queue overflows, the single-port use
of the data sub-banks, and the valid/ready rules on the grant, snoop and lane
channels.

``dv/unit/bank_smoke`` runs one bank against a lane memory and a host
stand-in. ``smoke`` covers hits, a read miss, full and partial write misses,
merged misses, write-backs, host RdShared hit and miss with GoAck, a device
write that snoops a host copy, host RdOwn of a dirty line, DirtyEvict, a fill
error and a flush probe. ``device_mix`` sends 4,000 concurrent device reads and
writes to 48 lines in two sets and checks every read against a reference
memory updated in acceptance order. The constrained-random bank testbench is
separate (``dv/unit/bank``).

Known limits
------------

* Device writes and replays take two pipeline slots (see above).
* The S2 decision is long for 480 MHz (forwarding mux, 16-way compare, victim
  choice and three buffer compares in one stage). It has not been through
  synthesis.
* A write-back carries tenant 0 to the lane, because the buffer does not keep
  the tenant.
