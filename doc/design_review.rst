Design review
=============

The architecture was reviewed before any RTL was written. The reviewers had no part in the plan and were given only the requirements and the plan. Their job was to break it with concrete cases (requests meeting on one line, full queues, errors and resets in the middle of an operation) and to recompute its budgets. Every fault they could show is listed below with the fix that went into the plan. A second review of the revised plan added the rows marked with letters, and the protocol models added the rows marked M. Rows marked T were found by tests after the bias flips and the tenant hold were added. Those two changes of the architecture were then reviewed in the same way, from the requirements and the documents alone, and with a Murphi model of the flips (see Protocol models), which added the rows marked R. That review worked through a flip meeting host requests in flight, a host dirty write-back, a snoop filter eviction, a promotion or demotion of the page, a range flush, a second flip of the page, full replay queues and MSHRs, a reset during a flip, a held tenant whose MSHR frees while its requests sleep, and tenants with an MSHR_MIN or MSHR_MAX of 0. R1 is fixed, and R3 is settled by configuration limits that control enforces. The fixes of R2, R4, R5, R6 and T6, and the engine's eighth copy slot, changed the plan again and were reviewed the same way before their RTL was written. That review added the rows marked V, and its fixes went into the plan before the RTL. The rows marked W were found later by working cases through the bank's write-back buffer. Their fix was then reviewed the same way, which added the rows marked X1 and X2, and a test of that fix with read misses found X3. The fix of X3 was reviewed once more after it was merged, which added the rows marked D. D1 has since been reproduced in a bank test, which fails, and D4 is closed in the bank scoreboard. The refused-offer turn of the write-back buffer, listed among the bank's known limits, is reproduced by ``tb_bank: wbb_offer_refused``, which fails too. The isolation work below the crossbar (the lane's busy bits and share wait) was reviewed the same way from the requirements and the documents, and added the rows marked I. Its first plan gave a reserved class to traffic within a tenant's MSHR_MIN. The review broke that plan (I1, I4, I5, I6, I8), and the busy bits replaced it before the RTL was written. The busy bits were then reviewed the same way, which added the rows marked B. The fix of B1 and B3 was reviewed the same way once it was merged, from the requirements, the documents and the change, which added the rows marked C. C1 was then reproduced in a lane test before it was fixed.

The README's known-issues list says which of the named tests fail today. Tests named ``tb_mig``, ``tb_hot``,
``tb_frame`` and ``tb_lane`` are in the unit testbenches under ``dv/unit``,
and ``tb_top`` tests in ``dv/top``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The bank holds a line modified by the device. A host RdOwn gets a clean GO-E and later drops the line without a message, so the next device read fills stale memory. A partial WrLine over the same dirty line loses the bytes outside its mask.
     - Data corruption
     - RdOwn moves the dirty bank copy into the write-back buffer before GO-E is sent. WrLine back-invalidates any host copy the snoop filter lists, then merges under its byte mask into the bank copy, or allocates with a fill when the bank misses.
     - ``tb_bank: host_rdown_dirty``, ``tb_bank: host_wrline_partial``, ``tb_top: host_rdown_dirty``, ``tb_top: host_wrline_partial``, message model (``make model``)
   * - 2
     - Line X is held for a GoAck and write W1 to X replays. The GoAck frees X, and a younger write W2 with the same AXI ID reaches decide first, so X ends with W1's data.
     - Data corruption
     - A request that meets a line with a replay pending replays as well, and replays of one line keep their order.
     - ``tb_bank: replay_order_goack``, pipeline model (``make model``)
   * - 3
     - A snoop filter eviction sends BISnpInv for X with no hold on X. A crossing DirtyEvict is dropped and a read of X fills from memory before the snoop data lands. A victim whose GO-E waits for GoAck lets the snoop overtake the grant.
     - Data corruption, ownership
     - The victim is never a line with anything in flight, a grant waiting for GoAck included. The eviction holds a tracker on the line, and every request to it replays until the snoop data is in the write-back buffer.
     - ``tb_bank: sf_evict``, ``tb_top: sf_evict_cross``, message model (``make model``)
   * - 4
     - A write-back of X waits behind a busy DDR5 port when a promotion of its page starts. The copy read overtakes the write and HBM receives old data.
     - Data corruption
     - The write-back buffer keeps every write until its B returns, and a copy read waits while the bank of its line holds a write to that line.
     - ``tb_mig: mig_wb_stall``, ``tb_top: mig_wb_stall``, migration model (``make model``)
   * - 5
     - A host RdShared to a device-biased page holds its line while it waits for the bias flip it started. The flip's drain probe for that line replays behind it forever. Device misses that wait for the flip block probes the same way.
     - Deadlock
     - Requests that wait for a page operation give up their line hold and MSHR and park until the commit. Probes never wait on parked requests, and replays wait for a wake-up event instead of spinning.
     - ``tb_bank: flip_host_hit``, ``tb_bank: flip_host_miss``, ``tb_bank: flip_park``, ``tb_top: flip_host_dev_page`` (host requests to a device-biased page whose line is modified in the bank), ``tb_top: flip_park_full``
   * - 6
     - During a flip to device bias the drain passes X while the host does not hold it. A host RdOwn to X then hits the bank, the flip commits, and a device write skips the snoop filter while the host holds X exclusive.
     - Ownership
     - From the cycle a flip enters the in-flight table, every host request, device miss and upgrade to the page parks. Each probe waits until the unparked transactions on its line have retired.
     - ``tb_bank: flip_park`` (host requests under the fence), ``tb_bank: flip_random``, ``tb_mig: flip_random``, ``tb_top: flip_to_device_host_m``; ``tb_top: flip_random`` runs host and device traffic on flipping pages with the ownership checker on, and is a listed known issue (see the README)
   * - 7
     - One tenant with a tiny migration budget, or at its frame quota, fills all eight page-operation slots. Demotions and flips cannot start and the other tenants move nothing.
     - Deadlock, isolation
     - Each tenant has a slot cap, one slot is kept for demotions and one for flips, and at most four candidates per tenant are queued. Operations start round-robin among eligible tenants, and a promotion starts only with its frame and a whole page of tokens reserved.
     - ``tb_mig: round_robin_caps``, ``tb_mig: tokens``, ``tb_mig: flip_tokens``, ``tb_top: mig_data_random`` seed 3 (budget check), ``tb_top: mig_bandwidth`` (each tenant within 1% of its budget)
   * - 8
     - A tenant at its frame quota has a candidate waiting, so the CLOCK hand demotes cold frames of other tenants, even below their minimums, and the waiting tenant gains nothing.
     - Isolation
     - A sweep started by a quota demotes only that tenant's frames and drops the candidate after one revolution without a victim. Every sweep skips tenants at or below their minimum.
     - ``tb_frame: quota_sweep``, ``tb_mig: quota_drop``, ``tb_top: mig_quota_burst`` (fails, see the README), ``tb_top: mig_frame_min``
   * - 9
     - All-hit reads return from four banks to random ports. A reorder buffer with one write port takes one line per cycle, so colliding returns stall and throughput tops out near 2.7 lines per cycle.
     - Target missed
     - The reorder buffer of each port is built from four 1R1W arrays, one per bank.
     - ``tb_top: throughput``
   * - 10
     - The bank hash spreads every page over all four banks, so a remap slice per lane would hold the same pages four times and cover only 1,024 distinct pages.
     - Target missed
     - One shared remap cache of 4,096 entries in four sub-banks, with a 16-entry translation buffer per lane for streams.
     - ``tb_remap: hit_rate``
   * - 11
     - A stream sends four reports of one page per cycle into a hotness sub-table that can do one read-modify-write per cycle, and the halving sweep never gets a slot.
     - Cannot be built
     - Each lane merges reports into (page, count) pairs, a combiner merges equal pages across lanes, the sub-tables are 1R1W with a same-set bypass, and the sweep owns one slot in every eight cycles.
     - ``tb_hot: counting``, ``tb_hot: sweep_load``, ``tb_hot: overflow``
   * - 12
     - With 16 copy buffers per operation each held until the write's B, copying one page takes about 880 cycles and a promotion about 1,135 cycles, well above the figure the plan gave.
     - Budget wrong
     - A copy buffer is freed once its write data has been sent. Four waves of 16 copies then take about 440 cycles and a promotion about 800 cycles.
     - ``tb_top: mig_promote_latency`` (870 cycles), ``tb_mig: promote_latency`` (917 cycles)
   * - 13
     - The error table could be read as freeing the source frame when a demotion's copy fails.
     - Frame leak, data loss
     - Only a promotion's destination frame is freed on an abort.
     - ``tb_top: mig_copy_error``, ``tb_top: migerr_demote`` (demotion copies fail and the page keeps its frame with exact data until a later demotion commits); ``tb_mig: random`` injects read errors while demotions run but does not report whether one hit a demotion
   * - 14
     - A reset between the remap table write and the frame table write of a commit leaves a page pointing at a frame that does not record it.
     - Data corruption after reset
     - The frame table entry is written before the copy and cleared after the commit, and the frame allocator rebuilds its lists from the frame table after reset.
     - ``tb_mig: reset``, ``tb_frame: rebuild``, ``tb_top: mig_reset``
   * - 15
     - A tenant at its hotness quota misses in a set that holds none of its own entries.
     - Undefined behaviour
     - The page is not tracked and the miss is counted.
     - ``tb_hot: quota``
   * - 16
     - A steady stream of writes to a page under promotion keeps uncopied lines dirty, so the commit never happens.
     - Livelock
     - Once every line is copied, new writes to the page wait for the commit.
     - ``tb_mig: copy_under_writes``, migration model (``make model``)
   * - a
     - A reset clears the snoop filter while the host still holds a line modified. A device write then takes the line without a snoop, and the host's later DirtyEvict is dropped.
     - Data corruption, ownership
     - After reset the block keeps ingress and host requests closed until the host reports on its link-ready input that it holds no line of the range. Before a planned reset, software writes back the host's dirty lines and flushes the banks.
     - ``tb_top: reset_host_handshake``
   * - b
     - An aborted promotion frees its frame while reads and writes routed to it are outstanding, so a late write can land in a frame already granted to another tenant.
     - Data corruption, isolation
     - On abort, routing to the destination stops at once, and the frame is freed only after every access already routed to it has completed.
     - ``tb_mig: mig_abort_drain``, ``tb_top: mig_copy_error``, ``tb_top: migerr_promote``
   * - c
     - A bias flip hangs because a miss to the page finds no room in the replay queue to park.
     - Deadlock
     - Every miss, upgrade and host request reserves a replay or park entry before it takes an MSHR or a line hold.
     - ``tb_bank: flip_park_full``, ``tb_bank: flip_park_overflow``, ``tb_top: flip_park_full``. Ops park in the replay entry they were admitted with or in their own tracker, and the bank's ``probe_only`` signal keeps the crossbar from loading a request the bank has no room for, so probes always get in
   * - d
     - A page whose candidate was dropped stays hot, so its counter never falls below the threshold and it is never queued again.
     - Lost promotion
     - When a candidate is dropped and its page stays in DDR5, the page's counter is set to half the threshold.
     - ``tb_hot: share_full``, ``tb_hot: drop_burst``
   * - e
     - Demotions take no migration tokens, so a tenant can move twice its budget.
     - Target missed
     - A demotion reserves a page of tokens from its tenant's bucket before it starts, and the CLOCK hand skips tenants that lack them.
     - ``tb_mig: tokens`` (demotions charge their tenant), ``tb_frame: clock`` (the hand skips tenants without tokens)
   * - M1
     - Two host RdOwn misses to lines of one snoop filter set decide before either fill returns. Both see a free way because the entry was only written at grant, so the set overflows and one host line is untracked.
     - Ownership
     - A host request takes its snoop filter entry at decide, when it takes its MSHR.
     - Pipeline model (``make model``), ``tb_bank: m1_sf_alloc``
   * - M2
     - A host RdOwn moves the dirty bank copy of X into the write-back buffer. A device read of X then snoops the host, gets a clean RspI, and fills from memory before the write-back has drained.
     - Data corruption
     - After a clean snoop response the miss looks up the write-back buffer again and fills from it when it holds the line.
     - Pipeline model (``make model``), ``tb_bank: m2_clean_snoop_wb``, ``tb_bank_smoke: host_paths``
   * - M3
     - Write W1 to X replays because the only way of the set waits for a fill. The fill wakes W1, which leaves the replay queue when it is re-issued, while W2 with the same ID is already in the pipeline one stage ahead and performs first.
     - Data corruption
     - A replay entry keeps its place, and still counts as pending for its line, from its re-issue until it decides again.
     - Pipeline model (``make model``), ``tb_bank: m3_replay_fill_order``
   * - M4
     - A write's lookup in cycle *c* answers ``write_wait`` in *c* + 1, while in cycle *c* the operation aborts (or commits) and pulses ``wake`` with nothing parked yet. The write then parks and no wake ever comes.
     - Deadlock
     - ``wake`` pulses in the cycle after its event, and a write whose ``write_wait`` answer arrives in a wake cycle, or the cycle after one, goes back through translation at once.
     - Migration model (``make model``), ``tb_lane: mig_park_wake``
   * - M5
     - A fill of a copied line is in the lane's route stage with ``read_dest`` when the promotion aborts and flips the epoch. If the lane counts an access only once it leaves the route stage, the old colour reads as drained and the frame is freed before the fill reads it.
     - Data corruption, isolation
     - ``epoch_busy`` counts an access from its lookup, the route stage included, and the engine ignores ``epoch_busy`` for a few cycles after a flip.
     - Migration model (``make model``), ``tb_lane: mig_epoch``
   * - M6
     - A promotion aborts while one of its own copy writes to the frame is still in memory. No lane access is in flight, so the drain ends at once and the frame is freed under the copy write.
     - Data corruption, isolation
     - A frame is freed only after the lanes' old colour has drained and every copy read and write of the operation has been answered.
     - Migration model (``make model``), ``tb_mig: mig_abort_drain``, ``tb_top: mig_copy_error``
   * - M7
     - A copy read is still in memory when its operation aborts, and a lane write to the same source line no longer hits the page and is issued beside it.
     - Order rule only, no data loss
     - The copy read's data is dropped, so either order is allowed, and the specification (Memory ports) states this exception.
     - Migration model (``make model``)
   * - T1
     - A bias flip parks more device misses to its page than the bank's replay queue holds. The next request waits in the crossbar's output register for a replay entry that only a flip's end can free, and the flip's probes queue behind it.
     - Deadlock
     - The bank raises ``probe_only`` while its free replay entries, less those of requests already in its pipeline, are at most two above the probe reserve, and the crossbar then loads only probes for that bank.
     - ``tb_bank: flip_park_overflow``, ``tb_top: flip_park_full``
   * - T2
     - A full-line device write allocates a line with no fill, so the bank does not know the page's bias, and a host request that hits the line would be answered as if the page were host-biased.
     - Ownership
     - Tags keep a bias-known bit. A host hit on a line of unknown bias moves the line to the write-back buffer and runs as a miss, and a miss served from the buffer asks the lane for the bias with a read that never reaches memory.
     - ``tb_bank: flip_host_wbb``, ``tb_lane: bias_only``
   * - T3
     - After reset the frame allocator's rebuild reads remap-table lines on its own memory source while a bias flip writes an entry of the same line through the remap unit.
     - Order rule, stale rebuild
     - The remap walker and the rebuild exchange ``write_pending`` and ``reads_out``, so a table write and a rebuild read are never in memory together.
     - ``tb_top: flip_park_full`` seed 5
   * - T4
     - The migration engine reads remap entries on its own memory source while a commit or flip writes another entry of the same table line through the remap unit.
     - Order rule
     - See the README's known issues for the state of the fix.
     - ``tb_top: mig_table_line``, ``tb_top: mig_bandwidth``
   * - T5
     - A tenant whose requests wait for MSHRs fills a bank's replay queue, and the bank takes no request from any other tenant until that tenant's fills return.
     - Isolation
     - The bank counts, per tenant, replay entries that wait only for an MSHR and raises a per-tenant hold to the crossbar past a share, and such entries sleep until their tenant can take an MSHR.
     - ``tb_bank: tenant_hold``, ``tb_ingress: xbar_hold``; the isolation target itself is measured by ``tb_top: iso_victim``
   * - R1
     - Software writes FLIP_CMD for page P, and the flip raises the fence and reads the table. A host RdShared of line X of P parks in its replay entry. Software then writes FLUSH_CMD over a range that holds P before the flip has asked for its drain, so the probe engine runs the flush first. The flush's line probe of X is chained behind the parked RdShared and waits for the wake, while the drain, and with it the wake, waits for the flush to end. The same loop closes without the fence when a host request parks on a hit of a known device-biased line while a flush runs.
     - Deadlock
     - A line probe of a range flush stays out of the line's chain, as a flip probe does, and waits only for a transaction on its line, so it passes parked ops, which hold nothing on the line. A drain that ran ahead of a waiting flush would break the specification's rule that flushes and flips use the probe engine in the order they were started, so that choice was not taken. The rule is in the specification (Range flush and invalidate) and the microarchitecture (Bias flips).
     - ``tb_bank: flip_flush_fence``, ``tb_bank: flip_flush_hit`` (both hang until the cycle watchdog without the fix), ``tb_top: flip_behind_flush`` (hung before the fix, passes since), flip model (``make model``, counterexample D1)
   * - R2
     - Tenant T has MSHR_MAX 2. Two host RdShared of T to lines of a device-biased page miss in bank 0, their fills say device, and both park in their trackers, keeping T's two MSHRs. A device read of T to line Y misses and waits in the replay queue for an MSHR of T. Device reads of other tenants to Y are chained behind it until the free replay entries fall to 6 and the bank raises ``probe_only``. The flip ends on its probes and wakes the trackers, but a woken tracker goes again only when more entries than that are free. So it never goes, T's MSHRs are never freed, and no entry in the queue ever issues.
     - Deadlock
     - Fixed. A host request that waits for a flip moves into the bank's host park array (one entry for each host answer slot, 64 in all) and gives up its replay entry, tracker, MSHR and filter way, so tenant T's MSHRs are free again as soon as its requests park. After the wake a park entry goes back into the pipeline from the array, and takes a replay entry only when one is free beyond the probe reserve (row V1).
     - ``tb_bank: flip_park_mshr`` and ``flip_refence_full`` (each fails on the bank from before the fix), ``tb_top: flip_park_mshr``
   * - R3
     - Tenant T has MSHR_MAX 0, or MSHR_MIN 0 while the other tenants' minimums add up to 128, so T can never take an MSHR. A device read of T to line Y misses in bank 0 and sleeps in the replay queue for good. Every later request to Y, whatever its tenant, is chained behind it, and so is the line probe of a range flush over Y, so FLUSH_BUSY never clears. Every flip drain asked for after that flush waits behind it, those flips never end, and every request parked under their fences or waiting for them hangs. A host request of T is never answered either, because host requests are never held and still need an MSHR of their tenant.
     - Deadlock
     - Every tenant must be able to take an MSHR: MSHR_MAX at least 1, and MSHR_MIN at least 1 or the minimums adding up to at most 127. The rule was first left to software. Control now refuses a register write that would break it, with PSLVERR, the old value kept and a ``CFG_REFUSED`` fault, so one tenant's configuration can no longer stall another (specification, Configuration limits). The sum of the frame minimums is held to FRAME_COUNT in the same way. Since the fix of R1 a flush's line probe also passes such a waiting request, so the flush, and the flips behind it, would still end.
     - ``tb_ctrl: config_limits`` and ``tb_ctrl: regs_rw`` (refused and accepted writes), ``tb_bank: flush_no_mshr`` (a flush over a line that waits for a tenant with MSHR_MAX 0, driven into the bank directly)
   * - R4
     - Tenant A's migration bucket is empty at MIG_RATE 1, which refills 64 tokens in 16,384 cycles. A host request of A to a device-biased page takes the flip slot, which waits for A's tokens, and every other flip waits behind it. Meanwhile host requests of any tenant that hit device-biased lines in bank 0 park in their replay entries, up to the host's 32 request credits, and are never held, and device requests to those lines are chained behind them. Once 6 or fewer replay entries are free the bank raises ``probe_only``, and no device request of any tenant enters bank 0 until A's tokens arrive and the flips end.
     - Isolation
     - Fixed. Parked host requests sit in the park array and hold no replay entry, so they never bring the bank to ``probe_only`` (rows V2 and V3). The engine keeps one pending flip per tenant and one for FLIP_CMD, merges a request into any pending or running flip of its page and direction, refuses a bank's request whose tenant already waits for another page (the bank asks again after the next wake), and starts, round robin, only a pending flip whose tenant's bucket holds 64 tokens. The specification (Bias flips) states the start bound.
     - ``tb_bank: host_park_iso``, ``tb_mig: flip_bound``, ``flip_merge_tenants``, ``flip_refused``, ``tb_top: flip_token_wait``
   * - R5
     - The remap-table line of device-biased page P answers every read with SLVERR. A host RdShared of P asks for a flip to host bias, the flip's table read fails, ``FLIP_ERR`` is logged, the bias stays device and the wake sends the request on. It finds the page device-biased again and asks again, as the specification says. The loop never ends, so the host request is never answered, while a fill error would have ended it with GO_ERR. Each round charges 64 tokens to the request's tenant and fills the fault queue.
     - Hang under a memory error
     - Fixed. ``akm_flip_if`` carries ``wake_failed`` and ``wake_to_device`` with the wake, and ``fence_page`` still names the flip's page in that cycle. A parked host request of that page that logged HOST_BIAS, woken by a failed flip to host bias, is answered GO_ERR and does not ask again, so its tenant is charged for one flip.
     - ``tb_bank: flip_error_host``, ``flip_error_other_dir``, ``tb_mig: flip_wake_bits``, ``flip_table_error``, ``tb_top: flip_err_table_read``, ``flip_err_table_write_host``
   * - R6
     - A flip of page P to host bias drains P, and its probes mark the bank copies of P host-biased. The remap-table write of the new bias then fails, so the table keeps device bias and the flip ends with ``FLIP_ERR``. A host RdShared hits one of the marked lines and is granted it. Once that bank copy is evicted, device requests to P go by the table's device bias and skip the snoop filter, so the host's copy is not invalidated when the device writes the line. After a failed flip to device bias the marked lines instead send every host request that hits them into a new flip, which finds the table host-biased and ends without probes, for as long as the lines stay in the bank.
     - Coherence under a memory error
     - Fixed. A flip whose table write fails drains its page again in the other direction before it drops the fence, so the bank copies get back the bias that the table keeps, and then wakes with ``wake_failed``. A failed table read needs no second drain, because no probe has run.
     - ``tb_bank: flip_write_error``, ``tb_mig: flip_write_error_drain``, ``tb_top: flip_table_write_err``
   * - T6
     - A host RdOwn hits a dirty line, the bank grants it with GO_E and hands the data to its lane as a write-back. The page's table walk fails, so the lane drops the write-back with WB_ERR, as the specification says. The host now holds the newer data clean and memory the older. A device read snoops the host, which answers clean, and its fill returns the older data, while host loads keep returning the newer.
     - Coherence under a memory error
     - A failed write-back keeps its buffer entry, which goes on serving fills, and the bank scrubs the line. The scrub waits for every tracker on the line, back-invalidates a host copy that the filter lists (a dirty answer is written back through the same entry), drops a clean bank copy and keeps a dirty one, and only then raises WB_ERR. The specification (Lost write-backs) says which writes are lost and what reads return before and after the WB_ERR. The entry stays valid until the scrub ends because of row V10.
     - ``tb_bank: wb_err_host_rdown``, ``wb_err_scrub_cross``, ``wb_err_merged_write``, ``wb_err_burst`` (each fails on the bank from before the fix), ``tb_top: wb_err_after_grant``
   * - V1
     - Parked host requests keep their trackers and, when woken, need a replay entry to go again. Sixteen host requests of page Q park in their trackers while 30 device reads of another tenant park in replay entries and raise ``probe_only``. The flip ends, a software flip of Q in the other direction starts at once, and the 16 woken requests decide under its fence with only 6 entries free, 4 of them kept for probes. The queue overflows or the second flip's probes never get in, and 46 ops hang.
     - Deadlock
     - A host request that waits for a flip holds neither a tracker nor a replay entry. It parks in the bank's host park array, which has an entry for every host request that can be at the bank, and a woken entry enters the pipeline only while the replay queue has room beyond the probe reserve.
     - ``tb_bank: flip_refence_full``
   * - V2
     - A tenant with an empty migration bucket sends 30 host reads to device-biased pages before any fill returns. The fills park 30 trackers, and counting parked trackers into the room rule closes the bank to every device request for about 16,384 cycles.
     - Isolation
     - Parked host requests are in the park array and are never counted into ``probe_only``.
     - ``tb_bank: host_park_iso`` (fails on the bank from before the fix)
   * - V3
     - Holding a tenant's host requests at the crossbar stops its bank's in-order host queue, so every tenant's host requests to that bank wait, the host port's request buffer fills and the whole port stalls, for as long as the tenant's flip waits for tokens or for its page.
     - Isolation
     - Host requests are never held at the crossbar. The park array bounds what host requests that wait for flips can hold.
     - ``tb_bank: host_park_iso``, ``tb_top: flip_token_wait``
   * - V4
     - Parked trackers counted in the all-tenant total of the tenant hold let one tenant's parks hold another tenant whose first miss waits for an MSHR.
     - Isolation
     - Parked host requests hold no MSHR and are not counted by the tenant hold at all.
     - No test of its own. With the park array the counted case cannot arise.
   * - V5
     - While the flip slot is busy with other tenants, tenant B's own promotions and CLOCK demotions take its 64 tokens each time its bucket refills, so B's pending flip never finds its tokens.
     - Hang of a host request
     - While a tenant has a pending flip, its promotions and demotions start only when its bucket holds at least 128 tokens.
     - ``tb_mig: flip_tokens_vs_promote``
   * - V6
     - Tenants A and B each have a pending flip of page P to host bias. A's runs, then B's runs too, fences P again and charges B a page of tokens. A FLIP_CMD whose tenant already waits for another flip would be refused with no status to show it.
     - Minor
     - A request is merged into any pending or running flip of its page and direction, whatever its tenant. FLIP_CMD has a pending register of its own and is never refused.
     - ``tb_mig: flip_merge_tenants``
   * - V7
     - A host request waits for a flip of P to host bias while a software flip of P to device bias runs first and its table read fails. A failure bit without a direction would answer the host request GO_ERR although its own flip has not run.
     - Minor
     - The wake also carries ``wake_to_device``, and GO_ERR is given only after a failed flip to host bias of the request's page.
     - ``tb_bank: flip_error_other_dir``
   * - V8
     - The second drain of a failed table write has no stated place in control's probe engine when a range flush was started during the first drain.
     - Minor
     - The specification (Bias flips) says that the second drain is an ordinary drain request and waits behind a flush started meanwhile. The fence stays up all that time, so nothing changes under it.
     - ``tb_mig: flip_write_error_drain`` (holds the second drain off for 400 cycles and checks that the fence stays up)
   * - V9
     - The memory tag is 9 bits and holds a 3-bit slot number. A table read of the flip in slot 8 would come back as slot 0's, the flip would never leave its read state, and everything parked under its fence would hang.
     - Deadlock
     - Copy slots 0 to 7 keep 3-bit numbers in their tags, and the flip's table read has a code point of its own. A checker asserts that every table answer reaches the slot whose read was granted.
     - ``tb_mig: flip_with_eight_copies``
   * - V10
     - A device read holds a snoop tracker on line X when the write-back of X fails. If the failed entry left the buffer at once, the read's fill would find nothing there and return memory's older data while the host still loads the lost data.
     - Coherence under a memory error
     - The failed entry stays valid, serving fills and answering the engine's buffer queries, until the line's scrub has ended, and WB_ERR is logged at that end.
     - ``tb_bank: wb_err_scrub_cross``
   * - V11
     - A newer write of X merged into X's buffer entry before it was sent is lost with the entry, although it reached the block after the lost write.
     - Minor
     - The specification (Lost write-backs) says that every write whose data went into the failed write-back is lost.
     - ``tb_bank: wb_err_merged_write``
   * - W1
     - Tenant 5 has one way per set. Its dirty lines X0 to X31 are evicted into the 32 buffer entries, reads of them miss and are filled from those entries, and each fill must evict the dirty line tenant 5 wrote into the way since. The buffer is full, so every fill waits for an entry while it pins its own. When the 32 writes fail, every scrub waits for the fill on its line. Nothing is ever freed and the bank hangs.
     - Hang under a memory error
     - The last free buffer entry is kept for the dirty victim of a fill whose own line has a buffer entry with its B in, and every other claim needs two free entries. The fill that takes it frees its pin and tracker at once, so its line's entry retires or is scrubbed, and the B of a pinned or failed entry wakes waiting fills. A device read, a partial device write or a host WrLine that misses a line whose write has failed waits for the scrub instead of pinning the entry again.
     - ``tb_bank: wb_err_full_scrub`` (fails on the bank from before the fix, by the watchdog), ``wb_err_miss_waits``
   * - W2
     - The same as W1 with writes that succeed, half of the misses being partial writes. The B come back while the fills pin their entries, a pinned entry is kept after its B, and the bank hangs without any memory error.
     - Hang
     - The kept entry of W1.
     - ``tb_bank: wbb_full_pinned`` (fails on the bank from before the fix, by the watchdog)
   * - X1
     - Tenant 5 has one way per set, and 31 streams each alternate partial writes between two dirty lines of their set. Every fill pins its own line's entry before that entry's B is in, waits for the B and then takes the kept entry as its line's entry retires, so the buffer stays at one free entry. Only these fills can claim it, and a host DirtyEvict, a flush of a dirty line, a flip probe of a host-E line and other tenants' dirty evictions wait until a stream slips (1,647 cycles for a DirtyEvict at a write-back latency of 400).
     - Starvation
     - An op that goes back for a new entry while only the kept entry is free sets ``buffer_starved``. While it is set, a partial device write or a host WrLine that misses a line whose entry has no B yet waits without a tracker or pin. The pinned fills drain through the kept entry, the next B of an unpinned entry frees a second one, and the bit clears when a new entry is claimed by an op other than a fill that gives up its pin. This first form of the hold left device reads out, which X3 fixes.
     - ``tb_bank: wbb_kept_starve`` (on the bank from before the fix the DirtyEvict took 1,647 cycles and the flush 1,223 against a bound of 1,050, and the flip drain met it). ``tb_top: wbb_starve_top`` takes read-then-write streams to the ports. On the tree before device reads were held it failed (a host DirtyEvict past 30,000 cycles against a bound of 3,950), and with the read hold it passes.
   * - X2
     - The bank learns of a failed write-back only when the B reaches its buffer, some cycles after the memory port's error response. A device read that misses in between pins the failed entry and returns the lost data, which the specification's rule for misses after the failure did not allow.
     - Minor
     - The specification (Lost write-backs) states the rule at the ports: a request of the line that is unanswered at the memory port's error response or arrives before the line's WB_ERR is in the fault queue may be served with the lost data, or wait for the scrub and be served with memory's data.
     - None at the ports. ``tb_bank: wb_err_miss_waits`` covers misses after the bank has seen the B.
   * - X3
     - The streams of X1 each read their line before writing it. The read misses and pins its line's entry before the B, the write then hits, and X1's hold does not apply to reads. The buffer again stays at one free entry, and at a write-back latency of 1,000 the DirtyEvict, the flush and the flip drain were all still waiting after 30,000 cycles. A first form of X1's hold that included reads failed ``wb_err_full_scrub``, because a read that reached the bank before its line's write-back failed then returned memory's data after the scrub, and the bank testbench's scoreboard flagged it.
     - Starvation
     - While ``buffer_starved`` is set, a device read miss also waits when its line's entry has no B yet. The specification (Lost write-backs) says that a request still unanswered at the memory port's error response may be served with the lost data or wait for the scrub and be served with what memory holds, so the RTL was right and the scoreboard was too strict. It now accepts memory's data for a read in that window. ``akm_bank_scrub_chk`` asserts that a starved buffer has two entries free again within 2L + 250 cycles (``starved_buffer_drains``).
     - ``tb_bank: wbb_kept_starve_read`` (on the bank from before the fix the DirtyEvict was still waiting after 30,000 cycles against a bound of 2,250, and on a copy without the fix ``starved_buffer_drains`` fails), ``wb_err_full_scrub``, ``wbb_kept_starve``, ``tb_top: rand_coherence``, ``flush_under_traffic``, ``tier_all_random``, ``tb_top: wbb_starve_top``
   * - D1
     - Reads held while the buffer is starved are not marked, so the tenant hold does not count them or the requests behind them on their lines, and every resource event wakes them ahead of new requests. About 30 held reads of one tenant (the pattern of X3) take the replay queue down to its reserve, and the crossbar then loads only probes for that bank, so other tenants' hits to the bank wait up to one write-back latency per starved episode.
     - Starvation (isolation target)
     - None yet. Proposed: a wait kind woken only by the entry's own B or the end of its scrub, with held ops counted as marked by the fairness unit. Such a fix, with an owner for the starvation bit, was built and passed the bank tests, and was taken out because of two top-level regressions (README known issue 4).
     - ``tb_bank: wbb_starve_victim`` and ``wbb_starve_owner`` fail on this bank (another tenant's hit waits 901 and 616 cycles against allowances of 256 and 304) and are listed as known issues.
   * - D2
     - ``starved_buffer_drains`` takes its latency L from every entry still waiting, so when a B never comes the bound grows twice as fast as the starved run and the checker never fires. Only the cycle watchdog stops such a hang.
     - Verification gap
     - None yet. Proposed: take L only when a B arrives, and bound the wait of any one entry on its own.
     - None
   * - D3
     - The starved-run counter of ``starved_buffer_drains`` restarts, rather than pausing, whenever an entry holds a failed write for its scrub, and after one cycle with two entries free. With a failed write-back every 1,000 cycles at a latency of 400 it can never fire.
     - Verification gap
     - None yet. Proposed: pause the count during a scrub, and end a run only when two entries stay free for a whole write-back latency.
     - None
   * - D4
     - The bank testbench keeps a line's lost version until the test resets it, so a read that reaches the block after the line's ``WB_ERR`` and returns the lost data still passes, although the specification says it returns what memory holds.
     - Verification gap
     - Once the line's ``WB_ERR`` is seen, the scoreboard fails a device read that reached the bank later and returns the lost data (unless memory holds the same data).
     - ``tb_bank: wb_err_read_after``, which passes.
   * - I1
     - A tenant at its lane share has a request set aside, and the lane refuses the tenant's further requests. The bank keeps pushing them into its four-entry lane queue, which fills, and a victim fill can no longer be pushed. A refused request also cannot be swapped for another, because the lane channel must hold its payload until taken.
     - Isolation target
     - Nothing is refused by class. The lane reports busy tenants, the bank's fill and write-back searches skip them, and their requests wait in their own tracker or buffer entries, which others pass.
     - ``tb_lane: tenant_busy``, ``tb_top: iso_victim``, ``tb_top: iso_victim_full``
   * - I2
     - A gate on the registered state of the share wait register lets the next request of a streaming tenant into the translate stage in the cycle the first one steps aside, and that request then holds the stage.
     - Isolation target
     - No gate. The bank stops feeding the tenant, so only requests queued before the busy bit rose can reach the stage. The second of those still waits there until the tenant is below its share, which the lane document lists as a known limit.
     - ``tb_lane: tenant_busy``, lane checker (``share_refused_steps_aside``, ``aside_tenant_busy``)
   * - I3
     - Under memory backpressure the lane's output queue and the ports' per-source queues fill with one tenant's accesses to a stalled port, and another tenant's access to a different port waits behind them.
     - Isolation target under backpressure
     - None yet. Listed as a known limit in the lane document and the README. The isolation tests run the memory models without backpressure, so they cannot show it.
     - None
   * - I4
     - A reserved class tied to MSHR_MIN gives nothing to a victim with MSHR_MIN 0, makes an aggressor with MSHR_MIN equal to MSHR_MAX reserved, and keeps no pending slot for a victim when two aggressors fill the lane's eight.
     - Isolation target outside the tested configuration
     - The class was dropped. The busy bit is the lane's own share rule, whatever MSHR_MIN is. The share rule keeps at most six of eight pending slots per tenant, so two aggressors can still take all eight, which stays a limit.
     - ``tb_lane: tenant_busy``. No test runs two aggressors or a victim with MSHR_MIN 0.
   * - I5
     - Strict priority for reserved fills in the bank's fill search starves an unreserved fill for as long as reserved tenants keep fills pending.
     - Hang of one tenant's access
     - No priority. A busy tenant's entries are skipped only until its own lookups are answered, which never waits on the bank, and the round robin is unchanged for every other tenant.
     - ``tb_top: iso_victim`` and every top-level test (cycle watchdog)
   * - I6
     - A two-entry output queue for reserved accesses under the route-room rule carries two accesses in three cycles.
     - Minor
     - No longer applies, because the output queue was not split.
     - None
   * - I7
     - While the frame allocator holds accessed-bit reports back, the route-room rule stops every request of the lane, including another tenant's accesses to DDR5 that send no report.
     - Isolation target with an aggressor on HBM pages
     - None yet. Listed as a known limit in the lane document and the README.
     - None
   * - I8
     - The reserved bit is lost in the pending slots, the replay register and the park places, a tenant with MSHR_MIN 0 and no MSHR counts as reserved, and the plan gave the bank's lane queue three entries instead of four.
     - Minor
     - No longer applies, because no reserved bit is carried. The busy bits need no per-request state.
     - None
   * - B1
     - The busy bit is registered from registered counts, and the bank picks its fill and write-back candidates a cycle ahead. When a busy aggressor frees one pending slot and the head of the share wait queue takes it, the bit reads low for about three cycles, and the bank pushes two or more new requests of the aggressor, which are refused. The queue gains an entry per freed slot, fills, and a refused request then holds the translate stage in about every second interval between the aggressor's answered lookups, with the victim's fills behind it.
     - Isolation target
     - The miss unit registers the bit from the shares after the cycle's allocation and release, so it follows the shares with no lag. The bank also sees a tenant as busy while it has a request in the share wait queue and in the cycle after one of its requests sat in the translate stage one slot short of its share. A freed slot then goes to the queue, and a tenant with nothing set aside lets at most five requests in per freed slot, one of which takes it (lane document, Tenant shares).
     - ``tb_lane: tenant_busy_queue`` (failed before the fix), lane checker (``aside_keeps_busy``, ``aside_tenant_busy``, ``aside_return_admitted``), miss checker (``busy_from_shares``), ``tb_top: iso_victim_full``
   * - B2
     - A skipped fill of a busy tenant also holds another tenant's request merged into it, flush and flip drain probes of the line, and page copies that wait on a skipped write-back. The lane document said the busy bits only delay the busy tenant's own requests.
     - Minor
     - The lane document now lists these waits. They are bounded by the busy tenant's walks, which never wait on the bank. The bank still skips such an entry, because marking entries that others wait on needs a change of the fill search and the write-back buffer.
     - None
   * - B3
     - While its tenant is busy, the oldest entry of the share wait queue also holds back entries of tenants that are no longer busy, usually the victim's.
     - Isolation target
     - The queue returns its oldest entry whose tenant is below its shares (a select over four entries), and entries above it move down.
     - Lane checker (``aside_returns_when_free``, ``aside_packed``). No test puts a request of a tenant that is no longer busy behind a busy one.
   * - C1
     - Tenant T holds its pending share while five of its writes are parked on a page under promotion whose translation is not in the buffer. On a wake the writes return ahead of the bank, so the bank's busy gate never sees them. Four step aside and fill the share wait queue, and the fifth waits in the translate stage, with the victim's reads behind it, until one of T's lookups is answered (about 30 cycles with six staggered walks).
     - Isolation target
     - The park returns a write only while its tenant is below its shares, by the same rule as the share wait queue, and empties its return register when the tenant took its last slot after the load. A parked write is back within eight freed slots of its tenant, and it keeps its park place until then, so eight parked writes of a busy tenant can hold every place and stop the bank's writes, with the reads behind them, for that long. A parked write can still take the last slot ahead of up to five requests of its tenant already in the bank's lane queue, and four of them then step aside with the fifth in the translate stage. The lane document lists this, and no test builds it.
     - ``tb_lane: tenant_park_busy`` (before the fix mean victim waits of 74.2 and 79.4 cycles against a bound of 15 and worst waits of 170 and 160 against 40, after it 5.1 and 5.1 with worst waits of 6 and 7), lane checker (``park_return_free``, ``park_return_admitted``)
   * - C2
     - No check covers the share wait queue's select at a place other than the first. A fault that shifts every place on a take from place 1 loses one request and sends another twice, and every lane assertion still holds, because ``aside_returns_when_free`` and ``aside_keeps_busy`` read the design's own signals.
     - Verification gap
     - The lane checker keeps a shadow queue of request tags built from the loads and the share rule alone. The lane's places must match it in every cycle, a take must pick the oldest entry whose tenant can take a slot and bring that tag into the translate stage, and a ready entry is never passed over.
     - Lane checker (``shadow_places``, ``shadow_take_ready``, ``shadow_take_oldest``, ``shadow_take_progress``) in every lane test. A scratch copy whose take left the taken entry in its place failed ``shadow_places`` in ``tenant_busy_queue`` on seeds 44 and 45. No lane test takes an entry from a place other than the first, because that needs entries of two tenants in the queue at once, so the check has not been seen to catch the fault of the failing case.
   * - C3
     - The bank model of ``tenant_busy_queue`` holds three requests where the bank's lane queue holds four, and it sends no write-backs, so the test never fills the share wait queue and never loads it in the cycle of a take.
     - Minor
     - The bank model has four places, chooses a fill and a write-back a cycle ahead, checks each again when it takes it, and pushes a taken write-back in the next cycle whatever the busy bits say. Fills and write-backs take turns, and in ``tenant_busy_queue`` the flood offers write-backs as well as fills.
     - ``tb_lane: tenant_busy_queue`` (at most two entries at once), ``tb_lane: tenant_park_busy``, which requires the queue to reach four entries from the bank model behind returning parked writes. No test loads the queue in the cycle of a take, which needs two tenants near their shares.
