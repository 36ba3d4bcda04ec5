Texel cache protocol
====================

The texel cache keeps 64-byte lines in ways, tracks each missing line in
an MSHR, and holds looked-up slots in reorder queues until their lines are
valid. This document gives the rules that the lines, MSHRs, pins and read
responses follow, and what the two Murphi models in ``model/`` check about
them. You run the models with ``make model``.

Line states
-----------

A way is invalid, pending or valid. Its tag holds the owner context and
the line address (surface key and tile coordinates), and a pending way
also holds the index of its MSHR.

.. list-table::
   :header-rows: 1

   * - Event
     - Way before
     - Way after
   * - Primary miss allocates the way
     - invalid, or valid with no pin
     - pending, one pin
   * - Secondary miss to the same line
     - pending
     - pending, one more pin
   * - Hit
     - valid
     - valid, one more pin
   * - Fill completes without error
     - pending
     - valid
   * - Error response on the fill, or the owner halts
     - pending
     - invalid
   * - Slot leaves the reorder queue
     - valid
     - valid, one pin fewer
   * - Context reset clear
     - any line of the context, no pin
     - invalid
   * - Best-effort pass parks for retry after a primary miss
     - invalid, or valid with no pin
     - pending, no pin
   * - Slot leaves the reorder queue as fill below the lead floor
     - pending
     - pending, one pin fewer
   * - Sweep of the surface key in the tag
     - valid, no pin
     - invalid

Any other event on a way is a protocol error. In particular a fill for a
way that is not pending on the same line, and a response for an MSHR that
is free or holds another line, never happen.

Rules
-----

#. A line hits only for its owner context. A lookup by another context
   misses and allocates its own line, even for the same address.
#. A pending or pinned way is never chosen as a victim. When no way of the
   set qualifies, or no MSHR is free, the slot stalls in the compare stage
   and reads the tags again every cycle. A display slot that found no
   qualifying way in its previous cycle steps aside for one waiting retry
   at a time. It keeps the ways it has taken and their pins, and it reads
   the tags again when it comes back in the next cycle.
#. A secondary miss joins the MSHR of the pending line and waits for its
   wakeup. No second read is sent.
#. Reads of one ID return in request order. Reads on different IDs return
   in any order. An ID with reads outstanding carries reads of one context
   only.
#. When a context halts, its slots waiting in the reorder queues are
   released as fill, its MSHRs are freed and their pending ways become
   invalid. Its reads stay in the read tracker. Their responses arrive
   with the context and are dropped because the context is halted.
#. An error response on a fill is treated by the cache as a halt of that
   context in the same cycle, without waiting for the fault unit. The
   cache keeps the context marked halted from then on, until the context
   reset clear, so later responses of the context are dropped even before
   the fault unit's halt arrives. A slot of the halted context that is in
   the compare stage in that cycle is passed on as fill and allocates
   nothing.
#. A context stays halted until its context reset clears it, and the
   reset clears only after the context has no slot in the cache, no MSHR
   and no read outstanding. So a late response can never meet a new MSHR
   of the same context.
#. A fill that completes in the cycle in which a slot merges into its
   MSHR sets that slot ready directly, because the slot's queue entry is
   written after the wakeup compares.
#. The tag read returns the words written in the same cycle (allocation,
   fill and halt invalidation), so a slot never compares against a tag
   that changed while it was being read.
#. A best-effort pass that parks in its retry buffer keeps the MSHRs it
   allocated but holds no pin, so a pending way can have no pin. It is
   still never a victim while pending, and its fill makes it valid as
   usual.
#. A sweep invalidates only valid ways without a pin. A pending or pinned
   way of the swept key is invalidated once it is valid and unpinned, and
   the sweep is not done before then.
#. A pass whose misses outnumber the MSHR offers allocates over several
   compare cycles. It keeps a mask of the banks it has taken and looks up
   only the others, so its own pending line is never a secondary miss of
   the same pass and holds one pin for it. The Murphi pipeline model runs
   one-line passes and does not cover this rule. The ``tcache_pins``
   test does.
#. A best-effort group goes out only when every pass of it is queued and
   no line that those passes pin is pending. A line is marked when a
   best-effort pass pins it while it is pending. Only the first pin marks
   it, and that pin comes from the oldest group of the context that needs
   the line, because a context's passes are looked up in order. The mark
   is counted against that group's epoch (four per context, a group or a
   run of groups each) and removed when the fill completes. A group can
   start once its epoch counts no mark. A halt clears the counts of its
   context, whose passes leave as fill anyway.
#. Staged passes release their pins when they leave the queue, like any
   other pass, because their texels are copied into the staging buffer.
   Among best-effort contexts whose way masks overlap, only one group at
   a time holds pins while its last pass is not queued, apart from one
   group set aside in its own staging region. A pass of another such
   context that would start or continue a group parks without a line
   meanwhile, so it holds no pin and marks no line. A group is set aside
   once its context has waited 64 cycles on its own limits, and its
   passes are then staged as their lines fill. Staging for full sets takes
   one region at a time, so a region is always left for the group set
   aside.

Models
------

``tcache_msg.m`` models the messages. Every lookup, read issue, response,
delivery, fault and reset step is one atomic rule, so it explores every
interleaving of them. ``tcache_pipe.m`` models the lookup pipeline cycle
by cycle: a tag read stage, a compare and allocate stage, the reorder
queue, the MSHRs and the read tracker. Each rule is one clock with its
inputs (a new slot, a read response with its resp, and a halt) chosen
freely.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - tcache_msg
     - tcache_pipe
   * - Contexts
     - 2
     - 2
   * - Line addresses per context
     - 2
     - 2
   * - Ways, all in one set
     - 2
     - 2
   * - MSHRs
     - 2
     - 2
   * - Read IDs
     - 2
     - 2
   * - Slots in flight
     - 3
     - 4 (two pipeline stages and a queue of 2)
   * - Streams
     - 1
     - 1
   * - States
     - 354,984
     - 260,200

Both models check the following in every reachable state:

* Ownership: a slot reads a way whose tag is its own context and line.
* Data: a slot reads only a valid way whose data came from a fill of its
  own line.
* No line is held in two ways, every pending way and its MSHR point at
  each other, and every pin belongs to a waiting slot.
* A halted context holds no MSHR. In ``tcache_msg`` it also has no waiting
  slot.
* An ID with reads outstanding carries one context.
* Order (``tcache_msg`` only): each slot carries a sequence number, and a
  stream must leave its queue in lookup order. In ``tcache_pipe`` the
  queue is a plain FIFO.
* Deadlock freedom: from every state the cache can drain. A quiesce rule
  stops new slots, faults and resets. After it every step consumes work,
  so a quiesced state that is not drained and has no step other than
  idling is reported as a deadlock.

What the models leave out
-------------------------

* A fill is one read in both models as ``make model`` runs them. The
  design sends two single-beat reads per line, and the first may fail
  while the second is still out. A run of ``tcache_msg`` with two reads
  per fill (4.1 million states) found no error.
* One stream. A run of ``tcache_msg`` with two streams (3.6 million
  states) found no error.
* Both of those runs took more than three minutes on a loaded machine, so
  ``make model`` keeps the smaller sizes. You can repeat them by setting
  ``NUM_HALVES`` to 2 and ``QUEUE_MAX`` to 4, or ``NUM_STREAMS`` to 2, in
  a copy of ``tcache_msg.m``.
* Every ID may be lent to either context. The reserved and lendable ID
  split of the read master is not modelled.
* Way masks, the BE MSHR share and caps, the retry buffer, the
  lead-floor fill, the surface-key sweep, the replacement order (the
  models take any qualifying way), multi-line footprints and bank
  conflicts.
* Groups of several slots, the best-effort start rule (rule 13), the
  staging regions, the one partly queued group on shared ways and the
  group set aside (rule 14), and the display slot that steps aside (rule
  2). The ``tcache_begroup``, ``tcache_group8``, ``tcache_be_pin_cycle``,
  ``tcache_be_display_pins``, ``tcache_be_aside``,
  ``tcache_be_aside_held`` and ``tcache_rt_way_wait`` tests exercise
  them.
* ``tcache_pipe`` has no context reset. ``tcache_msg`` has it, with the
  clear taken as one step once the context is drained.

Decisions
---------

The models fixed these choices, which the texel cache RTL must follow:

* Halt frees the context's MSHRs at once instead of holding them until
  the late responses return (rule 5). A read that never returns then
  costs the other contexts no MSHR. The price is rule 7, which keeps the
  halt in force until the reads have drained.
* The cache acts on an error response itself (rule 6). Waiting for the
  fault unit's halt would let the failed MSHR look like a pending line for
  a few cycles.
* A stalled slot reads the tags again every cycle rather than keeping its
  first read (rule 2).
* Tag writes are forwarded into the tag read of the same cycle (rule 9).
  The architecture names only the fill bypass of rule 8, and the model
  shows that it is not enough.

Counterexamples
---------------

The pipeline model found two faults in a pipeline that had only the
stalls and bypasses of the architecture (the fill bypass, the pinned
victim stall and the halt check in the compare stage). Rule 9 fixes both.
With rule 9 in place, removing any one of the three architecture items
from a copy of the model again gives a counterexample, and each of those
is listed as well. These copies are not part of ``make model``. Every
case below is a test for the texel cache testbench.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Back-to-back miss
     - Two consecutive slots of one context need the same line, which is
       not in the cache. The second reads the tags in the cycle in which
       the first allocates.
     - One MSHR and one pair of reads for the line. Both slots return the
       line's texels in order.
   * - Fill during the tag read
     - A slot needs a pending line. Its fill completes in the cycle in
       which the slot reads the tags, and the slot compares in the next
       cycle.
     - The slot hits the now valid line and returns its texels. The
       stream does not stall and no read is sent.
   * - Fill during the compare
     - A slot merges into a pending line's MSHR in the cycle in which that
       fill completes.
     - The slot is ready at once and returns the line's texels. Without
       the bypass the stream hangs.
   * - Pinned victim
     - Both ways of a set are pinned by queued slots that wait on other
       lines, and a new slot misses in that set.
     - The new slot stalls until a pin drops and never reads another
       line's data.
   * - Halt during the compare
     - A context halts (a watchdog, or an error response on another of its
       fills) in the cycle in which its slot allocates an MSHR.
     - The slot is returned as fill. No MSHR of the context remains and no
       read is sent for the slot.
