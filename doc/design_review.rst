Design review
=============

The plan of Lena-PMC was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported only the
faults they could show. A second review later read the plan and the
requirements again. The tables keep each failing case, its severity, the fix
and the test or run that exercises it. A row whose last column says "none
yet" has no test that shows the case on the design.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Host g holds X dirty and sends a writeback. A write to X by h sends a BI
       to g, g answers dirty with the writeback's data, and the writeback
       arrives afterwards. The writeback's NDR waited for a BI response that
       had already been used, and a read chained behind it was forwarded stale
       data.
     - Lost response, hang, data corruption
     - Writebacks chain like every request. At its turn a writeback is written
       only if its host is still the exclusive owner, otherwise it completes
       with an NDR and no media write. A writeback is never a forwarding
       source.
     - Message model (``make model``). Top-level tests
       ``sf_crossing_writeback`` (the read behind both included) and
       ``sf_random``.
   * - 2
     - Host a writes X (W1 waiting), reads X (R1, forwarded and freed) and
       writes X again (W2). W2 waited for R1's R data, which never comes, or
       raced W1 to media under another ID.
     - Deadlock or data corruption
     - Release points per entry type. A forwarded read releases its successor
       at the release point of its source write.
     - Tracker testbench, ``test_forward_chain`` and the random phase, which
       checks every media op against the release points of the older ops on
       its line (``dv/unit/tracker``).
   * - 3
     - Host k holds X exclusive. A write to X by g waits on a BI to k. An RD E
       by h behind it was forwarded at once and became exclusive while k still
       had write permission.
     - Single-writer breach
     - A read behind a full write is forwarded only after the write has
       finished its BI phase, and makes its own snoop-filter decision first.
     - Pipeline model (``make model``). Top-level test
       ``sf_read_behind_bi_write``.
   * - 4
     - A new line Y evicts V, held dirty by g. The dirty BI data of V was
       applied to the entry of Y, and V's data never reached media.
     - Data corruption
     - An eviction gets its own tracker entry from a reserve. It links as the
       tail of V's chain (it first headed it, which second-review case 4
       refuted) and writes the dirty data to V.
     - Pipeline model (``make model``). Home testbench, configuration ``sf``
       (``dv/unit/home``), with a set of lines held modified by one host, one
       of them evicted by another host's RD E, every line read back against the
       reference and checked on media. Top-level test ``sf_evict_dirty``
       (``h8m3`` build).
   * - 5
     - A write to X is compared against tail entry A at P0 and P1. A releases
       or is freed before the link at P2, so nothing wakes the write, or it
       links to a reused index.
     - Hang or misordering
     - P2 sees the tail's release and free events since the compare, and an op
       whose tail is gone starts at once.
     - Tracker testbench, ``test_release_bypass`` (``dv/unit/tracker``), and
       the top-level test ``same_line_race``.
       Pipeline model (``make model``) shows the hang without the bypass.
   * - 6
     - Releasing a shared extent cleared its shared bit, so sanitize writes
       skipped the snoop filter and the old owner's exclusive copy survived
       into the next tenant.
     - Isolation breach
     - Release clears only the host mask and keeps the shared bit until FREE.
       Sanitize ops take the snoop-filter path.
     - Configuration testbench checks that ``CFG_RELEASE`` keeps the shared
       bit until ``CFG_FREE`` (``dv/unit/config``). Top-level tests
       ``sf_sanitize_dirty`` and ``sf_release_in_flight`` run the
       snoop-filter path of the zero writes.
   * - 7
     - A crossing writeback reaches the home after its host's dirty BI
       response because the host's FIFO or quota held it back.
     - Lost response
     - The fix of finding 1 applies.
     - Message model (``make model``). Top-level test
       ``sf_crossing_writeback``, whose odd rounds hold the host's REQ
       channel at 90 %.
   * - 8
     - An eviction of X sends a BI to g while g's writeback is in flight. The
       writeback was written, the way freed, h wrote X, and g's dirty BI data
       then overwrote h's.
     - Data corruption
     - The eviction entry links as the tail of X's chain. A writeback that
       reached P2 before it is written by the owner and leaves no sharer, and
       one that reached P2 after it is processed after the BI and found
       stale.
     - Message model (``make model``). Top-level test
       ``sf_eviction_writeback`` (``h8m3`` build).
   * - 9
     - An absorbed writeback served as a forwarding source and a later read
       missed a newer write.
     - Data corruption
     - The fix of finding 1 applies.
     - Message model (``make model``). Top-level tests
       ``sf_crossing_writeback`` (a read behind the writeback) and
       ``sf_random``.
   * - 10
     - Two decoders of one host map two HPAs to one media line, or one decoder
       repeats a port. A BI reaches only one of the two copies, and a write
       through one alias overwrites the other.
     - Data corruption
     - Commit rejects repeated targets and overlapping per-port DPA ranges
       among the host's committed decoders.
     - Address-decode testbench (``dv/unit/addr_decode``) and the top-level
       test ``cfg_decoder``.
   * - 11
     - With a single read-write snoop-filter port every shared op used it
       twice, so shared streams ran at half rate and a burst added 4 cycles to
       a conflict-free shared read.
     - Target miss
     - The snoop-filter RAM is 1R1W, and only an op whose set an older op is
       about to write stalls.
     - Home testbench, configuration ``sf`` (``dv/unit/home``), in which a
       shared read adds 1 cycle to a private read and shared reads with meta
       NC on consecutive lines pass one home at 0.998 ops per cycle. The
       top-level test ``latency`` measures 9 cycles from REQ to AR for a
       conflict-free shared read against 8 for a private one.
   * - 12
     - Four hosts offering 1.2 ops per cycle to one home kept the host source
       eligible every cycle, so background ops never ran.
     - Missed bound
     - A background op that has been passed over by 32 picks of other sources
       takes the next slot at the home arbiter and the next pick at the
       dispatch arbiters. The wait is counted in picks rather than cycles, so
       the hosts keep 32 picks in 33 when picks come rarely.
     - Top-level test ``cfg_bg_progress``, tracker testbench
       ``test_background_age``, the age phase of the media testbench, and the
       proofs ``home_arb`` and ``media_queues``.
   * - 13
     - A read held its entry from P2 to the DRS, so 64 entries per home gave
       at most 49 reads in flight against the required 64.
     - Target miss
     - A read frees its entry when its R data is in the read buffer, whose
       slot holds host, tag and poison until the DRS.
     - Tracker testbench, ``test_read_free`` (``dv/unit/tracker``), the home
       testbench, which holds every R and counts exactly 64 reads outstanding
       at its port for several hosts, quotas and arrival orders, and the
       top-level test ``reads_in_flight``.
   * - 14
     - With random 8-way traffic a home stalled for about 27 cycles fills a
       host's depth-2 FIFO and blocks that host at every home.
     - Lesser, no target failed
     - The plan's claim is corrected. The FIFO depth is a parameter, and the
       throughput and isolation tests measure the effect.
     - Top-level tests ``home_stall``, ``perf_read``, ``perf_mix`` and
       ``qos_isolation``.
   * - 15
     - Two ports return poison in the same cycle. The single-write error FIFO
       kept one record and lost the other without counting it.
     - Lost error record
     - One record register per producer, drained round robin, and a drop
       counter for a record that finds its register or the FIFO full.
     - Top-level test ``cfg_errors`` and the configuration testbench.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A reset while the DRAM keeps its contents made every extent FREE again,
       so ADD_EXTENT could give an extent with an earlier owner's data to a new
       host, also in the middle of a release or a sanitize.
     - Isolation breach
     - The reset walk marks every extent SANITIZING, and every extent is zeroed
       before it becomes FREE.
     - Top-level test ``cfg_reset_stale`` and the configuration testbench.
   * - 2
     - A read served from dirty BI data released its successor when its data
       reached the read buffer, while the media write of that data was still
       outstanding, so the next read could fetch the older media value.
     - Data corruption
     - A read that received dirty BI data releases its successor, and frees its
       entry and write-buffer slot, only after the B response of that write.
     - Pipeline model (``make model``). Top-level tests
       ``sf_dirty_read_release`` and ``sf_pipe_dirty_read_release``.
   * - 3
     - Uncommitting a decoder while its host still caches lines of a shared
       extent leaves no HPA for the back-invalidate of the sanitize, which then
       hangs, or sends the BI to a moved HPA and loses dirty data.
     - Hang or data loss
     - An uncommit is refused while the decoder's DPA range contains a shared
       extent that is not FREE.
     - Top-level test ``cfg_uncommit`` and the configuration testbench.
   * - 4
     - A snoop-filter eviction headed the victim's chain and wrote the victim's
       dirty data while an older write to the victim was still outstanding
       under another AXI ID, so media could keep the older data.
     - Data corruption
     - The eviction links as the tail of the victim line's chain, so it runs
       after every older entry of that line. This replaces the first fix (a
       way whose line has an unreleased entry is not a victim), which let a
       parked entry wait without bound (row M3).
     - Message and pipeline models (``make model``). Top-level test
       ``sf_victim_lost_write`` (``h8m3`` build).
   * - 5
     - A forwarded read waited for the single write-buffer read port while its
       source write completed and its slot was reused, so the read returned
       another write's data.
     - Data corruption
     - A write's entry and slot stay allocated until every read forwarded from
       it has copied the data.
     - Tracker testbench, ``test_forward_slot`` (``dv/unit/tracker``).

Protocol models
---------------

The Murphi models (``make model``) found these faults in the plan beyond the
review cases. Each counterexample is kept in ``dv/tests/cases`` for the
snoop-filter tests.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - The eviction entry is allocated at P3, so host ops on the victim line
       that already passed their hazard compare miss it, start unlinked at P2
       and send a second BI.
     - Protocol breach
     - An eviction entry allocated at P3 becomes the tail that every host op
       in P0 to P2 on the victim line links behind.
     - Pipeline model, ``bi_pipe_eviction_hazard.txt``. Top-level test
       ``sf_eviction_hazard`` (``h8m3`` build).
   * - M2
     - A victim chosen only because its way is not busy lets a write queued
       behind the eviction overtake an earlier read's AR, or an entry waiting
       behind a live entry send a second BI while the eviction's BI is out.
     - Data corruption
     - The fix of second-review case 4 applies.
     - Message model, ``bi_victim_read_overtaken.txt`` and
       ``bi_victim_second_bi.txt``. Top-level tests
       ``sf_victim_read_overtaken`` and ``sf_victim_second_bi`` (``h8m3``
       build).
   * - M3
     - Under the rule of case 4, a parked entry can wait for ever while new
       requests keep every way of its set live.
     - Missed bound
     - Any way whose victim bit is clear is a victim, so a victim always
       exists. The eviction links as the tail of the victim line and hands
       the freed way to the parked entry at its last BI response, so no later
       op can take it. The bound is stated in the microarchitecture document
       (section Ways, victims and the bounded wait).
     - Message and pipeline models (``make model``) check the bound as a count
       of turns, and the message model shows the old rule exceeding it
       (``bi_victim_starved.txt``). Top-level test ``sf_evict_all_busy``
       (``h8m3`` build), which holds every BI slot and queues further lines
       of the set, without measuring the wait against the bound.

Review of the bounded victim rule
---------------------------------

The bounded victim rule (the eviction links as the tail of the victim line
and hands the way to the waiting op) changed the architecture, so it was
reviewed in the same way as the plan by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - With one eviction entry, the woken head of the way queue found an
       invalid way and used no entry. The next op in the queue waited for a
       free event that never came, or the head lost the entry to a younger op
       and queued again without limit.
     - Hang or unbounded wait
     - The head is woken when a unit is free and that unit is held for it
       until its replay leaves P3, whether or not it uses it. The next head is
       woken after that. An op keeps its place until its turn takes the unit
       or needs none.
     - BI engine checker (queue overflow). The models do not contain the
       queues. The snoop-filter testbench (``dv/unit/sf``) checks every wake
       against a model of both queues and their held units, with every way of
       a set busy.
   * - V2
     - A parked op that already held an eviction was woken by another way
       becoming invalid, took that way, and the eviction later handed a
       second way to the same line. A write then used the way without the
       holder and broke single writer.
     - Single-writer breach
     - A parked op that holds an eviction is woken only by that eviction's
       hand-over. Both models wake it only so.
     - Message and pipeline models (``make model``), snoop-filter checker
       (one way per line). No RTL test yet.
   * - V3
     - A zero write on the victim line that had compared before the eviction
       was allocated started unlinked and sent a second BI while the
       eviction's BI was out. The two media writes were unordered.
     - Isolation breach
     - The eviction links at its own P2 like a new op, so every op on the
       line that passed P2 before it, zero writes included, is older and runs
       first, and every later op links behind it. Its dirty write uses the
       background dispatch queue.
     - Tracker checker (chains) and BI engine checker. Top-level test
       ``sf_sanitize_evict`` (``h8m3`` build).
   * - V4
     - Read as written, the link rule relinked the replay of the parked op
       behind a later eviction of the handed way, which waited for the
       parked op in turn.
     - Deadlock
     - Only an op without a place on the line's chain links behind the
       eviction. A replay keeps its place.
     - Tracker (replays never link). No RTL test yet.
   * - V5
     - Reset did not clear the snoop filter, so victim bits without an
       eviction entry survived a reset (or came up set from a random
       initial state) until a set had no victim.
     - Hang
     - Each home clears every way after reset, one set per cycle, and set
       reads stall until the walk has finished.
     - Snoop-filter checker (no read during the walk). Top-level test
       ``sf_reset_evict`` (``h8m3`` build), a reset with evictions in
       flight.
   * - V6
     - The stated bound left out the dirty write of an eviction, the BIRSPs
       and background ops that take P0 slots ahead of a replay, and the
       other replays, and overcounted the chain.
     - Bound miscomputed
     - The bound is restated term by term with the replay order, the slot
       grant order and the background age rule it relies on
       (microarchitecture document, section Bound on the wait).
     - Not measured.
   * - V7
     - With no grant order for BI slots, an eviction that needs eight BIs
       could wait for ever while one-BI ops took every freed slot.
     - Unbounded wait
     - One slot covers every target of a line, each eviction entry owns its
       slot, and request slots are granted in queue order.
     - BI engine checker. The snoop-filter testbench (``dv/unit/sf``) checks
       slot room in every turn against a model in which a newcomer queues
       behind every waiting op.
   * - V8
     - First-review rows 4 and 8 still gave the refuted fix, and a cited
       counterexample file was missing.
     - Record
     - Rows 4 and 8 give the tail rule. The trace of the old rule's
       starvation is kept as ``bi_victim_starved.txt`` once its run (longer
       than 300 s) has finished, and that run stays outside ``make model``.
     - This document.

Review of the forwarding rule
-----------------------------

The forwarding rule (a forwarded line is copied into a read-buffer slot of
the reading host, so the forward holds nothing of the writer's past the copy,
and a read whose host has no read-buffer room is served from media after the
write) changed the architecture, so it was reviewed in the same way by a
reviewer who had no part in it. The cases were worked by hand through the RTL
and the documents of the change. Each row was then shown on the change with
a probe in the home unit testbench, and the probes are not in the suite.
No fault was found for a forward into a read buffer whose host quota or whose
whole set of slots is full, a release or a reset in the middle of a forward,
the writer writing the line again after the copy, a partial write or a
writeback as would-be source, two reads behind one write, a forward racing
the write's B response and its free, and the poison bit of forwarded data.
The snoop-filter path, where a read takes dirty data from a BIRSP, gave
rows F1 and F3.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - Minimal build, so lines of a shared extent are forwarding sources.
       Host 0 returns no DRS credit and holds its 48 slots at home 0, so
       ``buf_trk_fwd_room[0]`` is low. Host 1 writes X (W1, issued) and
       host 0 reads X (R1). Without room R1 is not forwarded and links
       behind W1 as an ordinary read. At W1's B response R1 is replayed and
       waits in host 0's read queue for a slot that never comes. Host 1 then
       writes X again (W2) or reads it, and each such request links behind
       R1 and holds one of host 1's entries, and W2's tag does not complete
       while host 0 keeps its credits. After 48 of them, on one line or on
       48 lines, host 1 is at its tracker quota and its reads of its own
       region at home 0 stop until host 0 returns its credits. The earlier
       rule forwarded R1 and released it at W1's B response, so W2 waited
       for nothing of host 0's. The interface specification of the change
       said in one section that such a host never stops another host's
       reads and accepted the wait in another. The full build has the same
       wait on shared lines, and a read that took dirty data from a BIRSP
       waits the same way for its media read.
     - Isolation breach
     - Fixed. Read-buffer room is reserved when the home takes a read
       (``lpc_home_rbuf_quota``). The home takes no read of host h while
       the slots h holds and its taken reads without a slot reach
       ``RBUF_QUOTA[h]``, and the read waits at the head of h's request
       FIFO instead. A read that leaves without a slot gives its
       reservation back when its poisoned DRS is formed. A forward uses the
       reservation of its read, so ``buf_trk_fwd_room`` now only checks
       free slots and forward-queue places. The sentence that accepted the
       wait is withdrawn from the interface specification. A taken read can
       still wait for a free slot while other hosts hold every slot, which
       the interface specification states.
     - Home unit test ``DRS hold`` in every ``tb_home`` build, where with a
       read-buffer quota of 4 for host 0 and a tracker quota of 8 for host 1,
       host 1's writes and a read of another line must finish within 3,000
       cycles while host 0 holds its DRS credits, and the checker
       ``lpc_rbuf_reserve_chk`` (every slot in use and every host read
       queued for AR is covered by a unit, and every unit is back in an idle
       home). Top-level test
       ``qos_drs_forward``.
   * - F2
     - R data arrives in every cycle while a copy reaches the holding
       register in cycle k. ``buf_disp_r_hold`` is high in k, but the R
       data taken in k is in the R register in k+1, so the hold stays high
       and ``media_rready`` is low in k+1 and k+2. The copy is written in
       k+2. The microarchitecture document says one cycle. Under a full R
       stream the copy path runs one copy in four cycles and takes two of
       those four cycles from R.
     - Lesser, no target shown to fail
     - Fixed. ``buf_disp_r_hold`` is driven from ``copy_read_q`` alone,
       the cycle the line is read from the write buffer. The R register is
       then empty one cycle after the holding register fills, the copy is
       written in that cycle at the latest, and R loses one cycle per copy.
     - Home unit testbench, every build, which checks that ``media_rready``
       is never low for two cycles in a row over the whole run.
   * - F3
     - Full build. Host 1 holds X modified with data D1, and media holds D0.
       Host 0 reads X, the BI to host 1 is answered dirty with D1, and host 1
       holds X invalid from then on. The read writes D1 to media from its own
       entry, the media answers that write with SLVERR and stores nothing, and
       the tracker drops the error and replays the read, which reads D0 from
       media and returns it to host 0 without poison. D1 is lost, and the
       DRS carries stale data although the interface specification (section
       Back-invalidate) says such a read returns the BIRSP's data. The
       media dispatch logs an ``ERR_MEDIA_WRITE`` record with host 0's tag
       for the write, but nothing in the response shows the failure.
     - Data corruption
     - Fixed. When the write of a read's dirty data gets a B error, the
       tracker does not read the line again. It releases the read's
       successor and completes the read with a zero, poisoned DRS, as a
       failed host write completes with a poisoned NDR. The interface
       specification states that outcome in its Poison table.
     - Home unit test ``dirty write error`` (``sf`` build, SLVERR on the
       media write of the line), in which the DRS is poisoned with zero data,
       media keeps its old line, and a later read of another host returns it.

Review of the reserve rule
--------------------------

The per-host reserves and the shared pool of the tracker entries and
read-buffer slots of a home (interface specification, section Tracker and
read-buffer shares) changed the architecture. Before their RTL was written,
the rule, with the requirements and the interface specification, was given
to a reviewer who had no part in it and who looked for a case where it
deadlocks, loses throughput at the specification's figures or lets one host
stop another. The reviewer worked the cases by hand and ran nothing. The
rule was then changed as the table says. The earlier design, in which a read
found its slot only at AR and the quotas alone shared a home, is the case
that the review started from. In it, two hosts that hold back their DRS
credits at the reset quotas hold every slot of a home, and the taken reads of
a third host wait at AR for their credits.

The reset quotas are an even share of each resource plus the reserve, so a
default home gives every host a quota of 24 tracker entries and 24 read-buffer
slots. A light host's burst can pass its even share of 16 while the pool has
room, and a host that floods a home or holds back its DRS credits keeps at most
24 of each, which leaves the hosts beside it their reserves and 16 units of the
pool. The home also takes the request of a host with the fewest recent
takes, so a flooding host gets only the take slots that the light hosts leave
and a light host's burst is not spread out behind it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Eight hosts and 8 entries per home, so every reserve is 1 and the pool
       is empty, and zero writes are queued at home 0. Hosts 1 to 7 hold
       back their NDR credits and keep their entries. When host 0's read
       frees its entry, host 0's use is still counted for four cycles, so a
       zero write takes the entry. When that write frees it, the next zero
       write has waited 32 cycles and takes it again by the age rule. Host 0
       gets no entry at home 0 until the sanitize queue is empty. Scrub
       reads take the slot of a host read that the home has taken in the
       same way at AR.
     - Isolation breach
     - Fixed. Background ops draw on the tracker pool only and are counted
       in it, so they never take a unit that backs a reserve. The home takes
       a background op only while that pool has room (``quota_arb_bg_full``
       into ``lpc_home_arb``), and its age keeps counting meanwhile. Hosts
       that hold back their credits and fill the pool then stopped zeroing
       and scrub at that home, so each home now has one tracker entry beyond
       E that only background ops take, counted as their reserve. A scrub
       read takes no read-buffer slot. Its R beat is dropped before the read
       buffer and frees its entry, so it never takes the slot of a host read
       and never waits for the read-buffer pool, while the hosts can still
       hold every slot of a home for the 64 reads in flight of the
       specification. Zeroing and scrub therefore no longer wait for the
       hosts' credits.
     - Checker ``lpc_rbuf_reserve_chk`` (every slot in use and every host read
       queued for AR covered by a unit, every tracker entry of a host
       request or background op covered by a unit) and
       ``lpc_home_reserve_chk`` (hosts and background never hold or reserve
       more than the capacity), in every home testbench and top-level run.
       ``lpc_home_reserve_chk`` also checks that background within its
       reserve is never held back and that background above it draws only
       on the open pool. The home unit test ``background hold`` runs the
       case with every request entry held by hosts that hold their NDR
       credits, and with every read-buffer slot held while a scrub read is
       taken and completes. Top-level tests ``qos_bg_reserve`` and
       ``qos_scrub_rbuf_full``.
   * - R2
     - Two reserves are raised while the pool is empty. One unit comes back,
       and both raises step in the same cycle, so the hosts hold or reserve
       65 of 64 slots and a read that host 0 takes inside its reserve waits
       at AR for a slot that only the raised hosts can free.
     - Isolation breach, if each raise were built on its own
     - The rule now allows one raise step per home, per resource and per
       cycle, as the RTL does. The lowest host steps first, each step takes
       a pool unit, and no host or background op draws on that pool while a
       raise is pending. The freeze is per resource.
     - ``lpc_home_reserve_chk`` (no raise step shares a cycle with a pool
       draw, a step is one unit and never passes the register, and the sum
       never passes the capacity). Tracker reserve test of the QoS unit
       testbench (reserves set on an empty home, then random traffic).
   * - R3
     - 64 reads in flight at one port from four hosts with writes queued.
       A write that the home has taken holds an entry until its NDR, so
       with E = 64 the reads reach 64 only while no write is in the home.
     - Ambiguity of the target
     - The interface specification states that the 64 reads need every
       entry, and that writes waiting in the request FIFOs behind the reads
       do not count. No setting of quotas or reserves can change it.
     - Top-level test ``reads_in_flight``.
   * - R4
     - A host sends a BIRSP in every cycle whose id names home 0 and no
       waiting BI. The home takes BIRSPs ahead of host requests and drops an
       unexpected one only after it has used an op slot, so home 0 takes no
       request of any host.
     - Isolation breach by a host that breaks the BIRSP rule
     - Fixed. Each host port keeps an outstanding bit per BI id, set by the
       BIREQ it sends its host and cleared by the BIRSP that passes, and
       drops a BIRSP whose bit is clear with the ``ERR_BI_UNEXPECTED`` record
       a home would log, so a home receives at most one BIRSP per BIREQ it
       sent. A host that withholds its BIREQ answers remains a stated limit
       of the interface specification.
     - Checker ``lpc_host_port_chk`` (a BIRSP passes only while a BIREQ of
       its id is outstanding on the host wires, no BIREQ is sent for an id
       that is outstanding, one record per dropped BIRSP). Host-side unit
       test phase ``strays``. Top-level test ``birsp_flood``.
   * - R5
     - The release point of a write was not defined in the interface
       specification. If it were the NDR, a scrub read behind a write of a
       host that holds back its NDR credits would keep its entry for as
       long as that host holds them.
     - Ambiguity
     - The interface specification (section Ordering and races) defines the
       release point of every request, a write's being its media write
       response, and says that a request never waits for the response
       credits of the one before it.
     - Home unit test ``DRS hold`` (host 1's writes behind the reads of
       host 0, which holds its DRS credits). For a scrub read behind a write
       of a holding host, none yet.
   * - R6
     - A read answered with dirty BIRSP data was said to return that data in
       one section and to read the line again from media in another, which
       gives different poison, records and corrected counts when media
       reports an error on the second read.
     - Ambiguity
     - The interface specification (section Back-invalidate) states the
       path of the RTL. The data is written, the line is read again, and
       the DRS carries what media returns.
     - Home unit test ``dirty write error`` for a refused write. For an error
       of media on the second read, none yet.
   * - R7
     - The rule said that the compared use and pool are never below the true
       ones, where the pool is never above. E was defined as at least 8 per
       home while the parameters refuse a build with fewer than 8.
     - Ambiguity
     - Both corrected in the interface specification.
     - Not applicable.
