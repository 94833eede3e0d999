Protocol models
===============

The back-invalidate protocol of the shared lines was checked with two Murphi
models before the snoop-filter RTL was written. The message model
(``formal/murphi/lpc_bi_protocol.m``) has hosts, a home and media that trade
messages in any order, and it checks ownership, data, order and deadlock. The
pipeline model (``formal/murphi/lpc_home_pipe.m``) has the same protocol run
through the home pipeline P0 to P4 cycle by cycle, with the snoop-filter set,
the tracker chains and their release points, and only the stalls and bypasses
of the design. Both are checked exhaustively with rumur at 3 hosts and 2
lines, which is the smallest size at which two requests collide on a line
while a third host holds it and a second line forces snoop-filter evictions.

Running the models
------------------

``make model`` runs both models, and then every plan rule, which is a rule of
the first design that a model refutes. It needs the ``rumur`` package and a C
compiler. The verifiers are generated with ``--threads 2`` and compiled with
``cc -O2 -mcx16 -lpthread`` in ``build/model/``, and each run is limited to
300 seconds. The target is not part of CI.

.. code-block:: text

   $ make model
   model: checking lpc_bi_protocol (limit 300 s)
   model: lpc_bi_protocol passed, 2561356 states, 8441859 rules fired in 148s. wall 148 s
   model: checking lpc_home_pipe (limit 300 s)
   model: lpc_home_pipe passed, 4410565 states, 12350721 rules fired in 184s. wall 184 s
   model: expecting "read returned data ..." with FIX_DIRTY_READ_RELEASE = false
   model: plan_bi_dirty_read_release reproduced, traces in build/model/plan_bi_dirty_read_release.log
   ...

A model fails the target when it reports an error, when its verifier exits
with an error, when it runs out of time, or when its log has no state count. A
plan-rule run fails the target when it no longer reports the error it is
expected to show, so a model that loses the power to find a known fault is
caught.

The plan-rule run of the earlier victim rule (``bi_victim_idle``, which must
report "parked entry waited past its bound") needs about 530 s, because the
starving trace is 26 steps deep. It is therefore not part of ``make model``,
and you run it alone with
``make model-faults MODEL_FAULTS=bi_victim_idle MODEL_LIMIT=900``. With the
bound check in place the plan rule ``VICTIM_RULE = 1`` first shows a stale
read ("read returned data that is not the latest in serial order"), which is
what its run now expects. Its lost-write trace of the earlier run is kept in
``bi_victim_lost_write.txt``.

Every rule of the specification that a model had to choose between is a
constant at the top of the model. The values in the file select the
specification's rules. The plan-rule runs copy the model into
``build/model/plan_NAME.m`` with one constant changed.

=============================== ================= ======================== ==============
Constant                        Model             Specification's value    Plan rule
=============================== ================= ======================== ==============
``FIX_DIRTY_READ_RELEASE``      both              ``true``                 ``false``
``VICTIM_RULE``                 message           ``3`` (eviction at the   ``0``, ``1`` or ``2``
                                                  tail, way handed over)
``VICTIM_TAIL``                 pipeline          ``true``                 not rerun
``FIX_EVICTION_HAZARD``         pipeline          ``true``                 ``false``
``P2_SEES_EVENTS``              pipeline          ``true``                 ``false``
=============================== ================= ======================== ==============

Results
-------

The table gives the figures of the two verifiers built by ``make model``
with two threads each, run side by side on the shared build machine (8 cores
under a load of about 10). The bound check and the new victim rule raised the
state counts from 1,472,674 and 2,795,395. With both models and the plan-rule
runs started together (``make -j3 model``) under a load above 20, both models
ran past the 300 s limit, so run ``make model`` without ``-j`` on a loaded
machine.

=================== ============ ============== ===========
Model               States       Rules fired    Run time
=================== ============ ============== ===========
``lpc_bi_protocol`` 2,561,356    8,441,859      148 s
``lpc_home_pipe``   4,410,565    12,350,721     184 s
=================== ============ ============== ===========

Once the rule was added that a parked entry holding an eviction is woken only
by that eviction's hand-over, both models were run again under a load of about
34, the message model with ``MODEL_LIMIT=1200`` and the pipeline model by hand
without a limit. They passed with the same counts as above (2,561,356 states
in 1,115 s and 4,410,565 states in 1,085 s), past the 300 s limit only because
of the load. The rule removes no reachable state in either model, because with
one way the level wake cannot hold while an eviction is pending.

Both models report no error with the specification's rules, including the
bound on the wait for a way. The state counts are after symmetry reduction
over hosts, lines and tracker entries, which are scalarsets.

Message model
-------------

Contents
~~~~~~~~

The message model has 3 hosts, 2 lines, one snoop-filter set of one way and a
home tracker of 4 entries, of which at most 3 hold requests and one is the
eviction reserve. Because the single way can track only one line, every access
to the other line needs an eviction, so evictions, parking and waking happen
in short traces.

Each host keeps a cache state (I, S, E or M) and a value for each line and has
at most one request outstanding. It issues RD with meta S, E or NC, WR and WRP
from I, stores to a line it holds E or M, evicts a clean line without a
message, and writes back a line it holds M. A writeback spends a step in the
request channel before it reaches the home, so it can cross a BI or arrive
after an eviction has taken the way. Every other request joins its line's
chain when it is issued. DRS and BIREQ are separate messages that a host takes
in any order.

The home keeps the snoop-filter way (tag, sharer vector, exclusive bit, and a
busy state derived from the BIs outstanding), a tail pointer per line, and for
each tracker entry its kind, its predecessor in the chain, its forwarding
source, its pending BI targets and any dirty data a BI returned. The media has
one value per line. Each tracker entry can have one media op in flight, a read
or a write, and the media performs the ops in any order, so an AR and an AW of
one line are not ordered, as with AXI IDs that differ. A read takes the media
value when it is performed, and a write stores its value when it is
performed, followed at once by its B. A partial write stores its value only if
the media still holds the value that was latest when the write was
serialized, and otherwise stores a value that matches no write.

A woken parked entry replays ahead of new requests in the RTL, so while an
entry is parked and its wake condition holds, no host request, writeback or
zero write enters the model.

The sanitize engine issues one zero write at a time, on a line whose release
snapshot has drained (no tracker entry and no host request on the line), and
host requests to that line are denied until the zero write completes.

Data is a counter. Every write, store and zero write takes the next value of a
budget of 2 per run, and the home's serial order is ghost state (the latest
value per line). A read records the latest value when it is served (when it
issues its AR, takes dirty BI data or takes forwarded data), and the DRS must
carry that value.

What it leaves out
~~~~~~~~~~~~~~~~~~

* A host has at most one request outstanding, over both lines. It reads and
  writes only from I, so there is no upgrade from S and no write to a line it
  holds.
* At most 2 writes (stores, WR, WRP and zero writes together) occur in a run.
  A budget of 2 writes per line (4 in all) ran past five minutes.
* Host requests other than writebacks join the chain when issued, and NDR
  delivery and BI responses are folded into the step that sends them. The
  order of requests between the two lines in one host FIFO is not modeled.
* Credits, quotas, poison, firewall denials and configuration ops are not
  modeled. Every channel has room.
* The pipeline timing is not modeled here (see the pipeline model).

Pipeline model
--------------

Contents
~~~~~~~~

The pipeline model has 3 hosts, 2 lines, one snoop-filter set of one way and
a tracker of 3 entries, of which at most 2 hold requests and one is the
eviction reserve. A rule named clock advances the whole home by one cycle. The
hosts, the BI answers and the media act between clock edges, and what they
did is seen at the next edge.

Each cycle is computed in this order:

#. Media completions reach the tracker. R data sends the DRS and releases the
   read. A B response sends the NDR and releases the write or the eviction.
#. P4 writes the snoop-filter set.
#. P3 takes the snoop-filter decision of the op there, launches BIs,
   allocates eviction entries, dispatches media ops and sends forwarded or
   dirty data.
#. P2 allocates a tracker entry for a host op and links it behind the tail it
   compared, unless that tail has been released or freed since the compare.
   A read behind a full write that has ended its BI phase goes on to P3 as a
   forwarded read.
#. The stages advance. An op in P1 stalls while any op is in P2 to P4, because
   every op in this model is on the one set. The set is read when the op
   leaves P1.
#. P0 takes a BI response, else a replay of a woken entry, else a host op
   whose entry will be free at P2.
#. Parked entries whose set has a usable way are woken.

Hazard compares are done at P0 and are kept current while the op waits in P0
to P2. An entry allocated at P2 by an older op (and, with the specification's
rule, an eviction entry allocated at P3) becomes the op's tail, and a release
or free of that tail marks it gone.

The model checks, besides the properties of the message model, that an op
never finds at P3 a set that changed after its read at P1, and that P2 never
links behind a freed, reused or released entry.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Hosts issue RD S, RD E and WR only. RD NC, WRP, writebacks and sanitize are
  left to the message model.
* One write or store per run. With two writes and three request entries the
  model ran past five minutes.
* Two request entries and one reserve entry. With three request entries the
  model ran for about 270 s, too close to the limit.
* There are no configuration ops, no background ops, no QoS weights and no
  dispatch queues. Round-robin choices are free choices of the model. Media
  latency is any number of cycles, and every completion that is ready is seen
  at the next edge.
* One snoop-filter set, so every shared op stalls behind every other one. The
  stall condition of a home with more sets (match on the set index) is not
  exercised.
* One way and one eviction entry. A second op that needs a way while the
  eviction entry is taken cannot arise with two lines, so the home's way
  queue is not exercised. BI slots are not limited.

Properties
----------

============================================ ===========================================================
Property                                     Meaning
============================================ ===========================================================
single writer                                a host in E or M means every other host is in I
every cached copy holds the latest value     a host in S, E or M holds the latest value in serial order
read returns the latest value                a DRS carries the value that was latest when the read
                                             was served
media holds the latest value of a quiet line with no host in M and nothing in flight on a line, the
                                             media holds its latest value
snoop filter is inclusive                    every host with a copy is a sharer of a tracked way (in
                                             the pipeline model, after the set write pending in P4)
no transaction waits forever                 every tracker entry can fire a rule itself, or waits only
                                             on entries that can, without a cycle
a parked entry waits a bounded time          while an entry waits for a way, at most
                                             ``PARK_BOUND`` = 2 x ``REQ_ENTRIES`` - 1 other entries
                                             take their turn
unexpected message                           a DRS, NDR, R, B or BI response that no state expects, a
                                             second BI to one host and line, two entries owning one
                                             BI, or two dirty BI responses is an error
============================================ ===========================================================

The deadlock property is a wait-for check made in every state. An entry that
waits on its predecessor, on a parked way, on a forwarded copy, on a BI answer
or on media is followed to what it waits on, and every entry must reach one
that can move. The verifiers also run with rumur's check for states with no
enabled rule. Starvation, where an entry can move but other traffic keeps
taking its turn, is checked only for the wait for a way. Each entry that
parks counts the turns that other entries take until its own turn ends
without parking, and the count may not pass ``PARK_BOUND``. The bound is the
entries that can be ahead of the eviction on the victim line
(``REQ_ENTRIES`` - 1), the eviction itself, and the entries woken together
with the parked one (``REQ_ENTRIES`` - 1). Under the earlier victim rule (a
way whose line has an unreleased entry is not a victim) new requests on the
victim line pass the parked entry without limit, and the message model shows
it.

Decisions
---------

The models decide the points below, and the RTL makes the same choices.

* A forwarded read releases its successor when its source write has released
  and the read itself has copied the data after its own BI phase. The read's
  BIs therefore never overlap those of the entry behind it.
* After the BI phase of a write, every holder other than the writer is
  removed, the exclusive bit is cleared, and the way is freed when no sharer
  is left. A zero write removes every holder and frees the way.
* Each BI response removes its host from the sharers, and clears the
  exclusive bit when no sharer is left. RD S then adds the host and clears the
  exclusive bit. RD E leaves the host as the only sharer with the exclusive
  bit set. RD NC changes only what its BIs changed.
* RD NC, WR, WRP and zero writes to a line that the filter does not track
  need no way, because no host holds the line. Only RD S and RD E allocate.
* A writeback is from the owner when its line is tracked, the exclusive bit is
  set and its host is the only sharer. Its data is then the latest value.
* A partial write that receives dirty BI data merges the two into a full line
  write. Without dirty data the partial write goes to media with its byte
  mask.
* An eviction hands the way to its parked entry as soon as its last BI
  response arrives, even if it still has dirty data to write. The way then
  holds the parked entry's line with no sharers.
* A parked entry that found no free eviction entry wakes when its set has a
  free way, a way that already holds its line, or a way without the victim
  bit and a free eviction entry.
* A write, writeback or zero write that removes the last sharer of a way with
  the victim bit set leaves the way valid with no sharers.
* A parked entry that holds an eviction is woken only by that eviction's
  hand-over, never by the level condition above.
* A tracker entry is not reused while its media op is in flight, because the
  write-buffer slot has the entry's index.
* A BI that reaches a host with a read outstanding to that line makes the fill
  single use, even when the BI belongs to an older phase. The host cannot tell
  the phases apart, and a single-use fill is always safe.
* A forwarded or dirty DRS leaves at P3, one cycle before the sharer bit is
  written at P4. No other op can read the set in that cycle, because of the P1
  stall.

Findings
--------

Each counterexample is kept as a case for the snoop-filter tests in
``dv/tests/cases/`` with a header line that says what it shows and which rule
prevents it.

.. list-table::
   :header-rows: 1
   :widths: 30 30 25 15

   * - Case
     - What the model showed
     - Rule taken
     - Test case
   * - A read served from dirty BI data is released at once, as the general
       read rule says.
     - The next read issues its AR while the AW of the dirty data is still in
       flight and returns the older media value (both models).
     - The read releases its successor, and frees its entry and write-buffer
       slot, only after the B response for that data.
     - ``bi_dirty_read_release.txt``, ``bi_pipe_dirty_read_release.txt``
   * - Victim chosen only because it is not busy, with the eviction heading
       the chain and the waiting entries held behind it.
     - The eviction splits the victim's chain. A write queued behind the
       eviction runs beside an older write of the same line, the two reach
       media under different AXI IDs in the wrong order, and the media ends
       with the older value. The same root cause lets an eviction write a
       host's newer dirty data before an older write's B response.
     - A way whose line has any unreleased tracker entry is never a victim.
       Parked entries wake when that condition clears.
     - ``bi_victim_lost_write.txt``
   * - Same victim rule.
     - An eviction of a line whose read still has its AR out finishes at
       once, a write behind the eviction reaches media first, and the read
       returns the newer value.
     - Same rule.
     - ``bi_victim_read_overtaken.txt``
   * - Victim chosen only because it is not busy, and entries waiting behind
       live entries of the victim keep their links.
     - A waiting RD E starts when its predecessor releases and sends a second
       BI to a host while the eviction's BI is still outstanding.
     - Same rule.
     - ``bi_victim_second_bi.txt``
   * - The hazard compare covers entries allocated at P2 but not the eviction
       entry allocated at P3.
     - A WR that compared its line before the eviction was allocated starts at
       P2 with no predecessor and sends a BI to the host that the eviction is
       still invalidating.
     - An eviction entry allocated at P3 becomes the tail seen by every host
       op in P0 to P2 on the victim line, as an allocation at P2 does.
     - ``bi_pipe_eviction_hazard.txt``
   * - P2 does not see the releases and frees since the compare (the rule
       from the design review, switched off to confirm the model finds it).
     - P2 links a new op behind an entry that has already been freed.
     - P2 sees every release and free of the compared tail.
     - ``bi_pipe_p2_events.txt``
   * - A way whose line has any unreleased tracker entry is never a victim
       (the rule above), and a parked entry wakes when that condition clears.
     - New requests on the victim line keep it live while the parked entry
       waits, and other entries take their turn past the bound (message
       model).
     - Any way whose victim bit is clear is a victim. The eviction links as
       the tail of the victim line and hands the way to the parked entry at
       its last BI response.
     - ``bi_victim_starved.txt``

The rules in force for the victim are those of the last row.

Rules for the snoop-filter RTL
------------------------------

The snoop filter, BI engine and tracker must follow these rules, which the
models check.

#. Every request to a line is served in the order it passed P2, and an entry
   starts only when its predecessor reaches its release point. An eviction
   entry links in the same way and becomes the tail of its victim line.
#. A shared op stalls at P1 while an older op in P2 to P4 is on its set. There
   is no bypass of the snoop-filter set.
#. The hazard compare covers tracker tails, entries allocated at P2 by older
   ops, and eviction entries allocated at P3 by older ops. Between the compare
   and P2 the op must see every release and free of its tail, and starts at
   once if its tail is gone.
#. A way is chosen as victim only if its victim bit is clear. The choice sets
   the bit, and an op that removes the last sharer of such a way leaves it
   valid. The entry that needs the way parks.
#. An eviction entry comes from the reserve and links as the tail of the
   victim line, so it starts after every older entry of that line. At its
   turn it BIs every holder of the victim, hands the way to the parked entry
   after the last BI response, and writes any dirty data to the victim line.
   It releases its successor at that write's B response, or at the last BI
   response if no data came back dirty.
#. A read served from dirty BI data sends the data to its host at once,
   writes it to media, and releases its successor and frees its entry only
   after the B response.
#. A read behind a full write is forwarded once the write has ended its BI
   phase, after its own snoop-filter decision. It releases its successor when
   the write has released and the read has copied the data. A read behind a
   partial write or a writeback waits for the release point.
#. A writeback is written only if its host is still the exclusive owner. Any
   other writeback is stale and completes with an NDR and no media write.
#. A write ends its BI phase when every BI it sent has been answered. It then
   takes its place in the serial order, and only then may a read behind it be
   forwarded.

Host rules for back-invalidate
------------------------------

The models hold only if every host follows these rules, and the host BFM must
follow them too.

#. A host answers every BIREQ without waiting for any of its own requests.
#. The answer is dirty with the line's data if the host holds the line M, and
   dirty with the writeback's data if it has a writeback to the line that has
   not completed. Otherwise it is clean. After the answer the host holds the
   line I.
#. A host sends no new request to a line while its writeback to that line is
   outstanding.
#. If a BIREQ for a line arrives while the host's read of that line is
   outstanding, the fill of that read is used once and not cached.
#. A host may drop a line it holds S or E at any time without a message.
#. A host always returns NDR, DRS and BIREQ credits, and the home always
   accepts a BIRSP.
