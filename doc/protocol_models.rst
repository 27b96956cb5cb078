Two Murphi models check the map-cache protocol before mm_xlt and mm_mshr are
written. ``dv/murphi/map_cache_msg.m`` works at the level of messages between
mm_xlt, mm_mshr, mm_gtd, the DRAM and the flash. ``dv/murphi/xlt_pipeline.m``
works cycle by cycle on the mm_xlt tag pipeline with its tables. Both are run by
``make model`` with Rumur, and each run fails on any error, any unmet cover
point, a deadlock or a time-out.

Message model
-------------

The requesters are a host reader (lookups, unbounded), a host writer (three
writes or trims, each to either LPN) and the allocator (one compare-and-swap per
completed write, from its write-buffer value to its PPA). Each requester holds
one credit. Every write carries a value of its own, so a stale or foreign value
can be told apart from a fresh one.

We use one set with one way and two map pages, one LPN on each. With a single
way every change of page forces an eviction, and a dirty page forces a
write-back first. The model contains:

* the tag row (state, map page, dirty, pin count) and the miss state with its
  waiter list, fill fence, directory lookup, fill write and replay
* the update line table, with the new value held as soon as it is known
* DRAM with unordered reads and writes, and flash with a directory and two
  stored images per map page
* write-back with at most one in flight per page, re-dirty during write-back,
  and the directory update before the way becomes clean

A message that arrives in a state that does not expect it stops the run with an
error in the receiving rule.

Pipeline model
--------------

The cycle model has the same requesters and size, with two host updates. The
hash is folded into the tag read stage, because one set has nothing to hash, so
the stages are tag read, compare and select, and DRAM request. One rule is one
clock edge. It retires the ring head, runs the DRAM request stage, runs the
compare stage, moves the tag read stage forward and admits one input. mm_mshr,
mm_gtd, the DRAM (read, read data, and write as three separate events) and the
flash move between clock edges with any delay.

The model contains the tag row, the tag write forwarding from the compare stage
into the row that the tag read stage delivers, the outstanding DRAM read ring
(issue order, retired out of order, one head entry per cycle), the update line
table, the miss entries with waiter lists and the retry list, the write-buffer
records and the release fence. Every tag write is made in the compare stage by
an operation that travels through the pipeline.

Properties
----------

Both models check the same properties, and the cycle model adds the last two.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - property
     - check
   * - ownership
     - no two valid ways hold one map page, and no request hits a way that is
       being taken
   * - data
     - every read returns a value the entry held while the read was in flight,
       and every update reads the value that the entry held when it entered
       the line table
   * - clean means flushed
     - a clean resident page equals the image the directory names, also when
       it is evicted
   * - order
     - with no write-back in flight the directory names the newest image of
       the page
   * - progress
     - no deadlock, a quiescent state has no pending request, and from every
       state all requests can complete
   * - fill fence
     - a fill never writes the DRAM slot while a lookup issued before the way
       was taken is outstanding
   * - write-buffer release
     - a lookup never returns a write-buffer slot that has been released

The data check linearizes every update where it enters the line table. This is
stricter than the interface, which lets a read that overlaps a write return
either value. With one way, the check that no two ways hold one page cannot
fail, so at this size ownership rests on the check that no request hits a way
being taken (cycle model) and on the errors for unexpected messages. Each model also has cover points (a swap that loses to a newer
update, an update during write-back, a parked miss, a lookup that returns after
its way was taken, a release held by the ring and others), and a cover point
that is never reached fails the run.

Results
-------

Measured with ``make model`` (two verifier threads). The run time depends on
the load of the machine, and the range covers our runs.

.. list-table::
   :header-rows: 1

   * - model
     - pages
     - ways
     - updates
     - states
     - run time
   * - map_cache_msg
     - 2
     - 1
     - 3
     - 365,585
     - 5 to 7 s
   * - xlt_pipeline
     - 2
     - 1
     - 2
     - 2,469,317
     - 56 to 68 s

Both models pass. We also ran the message model with three pages on two ways.
It explored 31.9 million states with no error in six to ten minutes, depending
on the load, and its progress check did not finish within ten minutes. That
size is therefore not in ``make model``.

What the models leave out
-------------------------

* GC and checkpoint requesters. A write-back may start on any dirty, unpinned,
  resident way at any time, which stands for misses, the dirty threshold and
  checkpoints.
* More than one set, more than one entry per DRAM line, and more than one
  credit per requester.
* Victim choice, which takes the first free way and then the first clean,
  unpinned one.
* Uncorrectable map reads, location epochs and erase (rule 6), versions beyond
  their order, valid-count deltas, and reset.
* In the message model, DRAM read data returns when the read is served. Only
  the cycle model delays read data after the read.

Decisions
---------

The architecture left these open. The models assume them and they belong in
the specification.

1. An update is linearized, and its version stamped, when it enters the line
   table in the DRAM request stage. A write or trim completes to its requester
   only after its DRAM write is acknowledged.
2. The line table holds the new value as soon as it is known, at once for a
   write or trim and after the compare for a compare-and-swap. A lookup that
   finds a known value returns it without a DRAM read. A lookup that finds a
   compare still pending, and any later update of the line, is parked and
   replayed ahead of new requests when the line changes, so the pipeline never
   stalls.
3. An update sets the pin and the dirty bit in one tag write at its tag hit.
   A swap that loses leaves the page dirty, which costs one extra write-back
   and nothing else. An update parked behind the line table drops its pin
   through an unpin operation and pins again on replay.
4. mm_mshr never writes a tag row directly. Way allocation, fill done,
   write-back start, write-back clean and unpin enter the pipeline as
   operations ahead of replays and new requests, and write the row in the
   compare stage. One forwarding path, from the compare stage into the row
   delivered by the tag read stage, then covers rule 1.
5. The allocate operation chooses its victim and checks that the page is not
   already present in the compare stage, on the forwarded row. A request that
   misses before the allocate operation has written the row joins the miss
   entry of its page.
6. The fill fence point is the ring tail after the DRAM request stage of the
   same cycle has issued. A lookup that hit the way one cycle before the way
   was taken issues its read in the cycle of the take and must be fenced.
7. The ring retires in order, so an entry that returned early stays until the
   head returns, and its occupancy is not bounded by the requesters' credits.
   mm_xlt admits a request only while the ring has a free entry for it and for
   every request already in the pipeline. This holds back request channels
   only.
8. The pin that a fill holds is dropped by an unpin operation that enters
   behind the last replayed waiter, so no replay can miss again.
9. The dirty bit is cleared when the way enters WRITING, not when the
   write-back completes. The write-back start is checked again in the compare
   stage (resident, dirty, pin count zero) and is dropped if the check fails.
10. The release fence is the ring tail when the swap finished, that is, when its
    write was acknowledged or its compare failed, and it applies whether or not
    the swap won.

Counterexamples
---------------

In the traces and cases below, X and Y are LPNs on map pages A and B of one set.

The first run of the cycle model overflowed the outstanding-lookup ring. The
reader's lookup sat at the ring head with its data outstanding. The writer's two
updates returned behind it but could not retire, and the allocator's swap then
needed a fourth entry in a ring sized for three credits. This led to
decision 7.

To show that the checks can fail, we ran each model with one rule broken, in
copies that are not kept in the tree. Every broken copy failed within a few
seconds. The traces below are the shortest ones, found with one verifier
thread.

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - broken rule
     - caught by
     - trace
   * - no fill fence (message and cycle models)
     - read data, fill fence
     - Read X issues its DRAM read. Write Y misses and takes the clean way.
       B's fill and Y's update reach the slot before X's read is served, and
       the read returns Y's write-buffer value.
   * - fence point taken before the same-cycle read
     - fill fence
     - A lookup of X enters one cycle ahead of the allocate operation for
       B. The lookup issues its read in the cycle the way is taken, is not
       counted, and the fill writes the slot while it is outstanding.
   * - no tag forwarding
     - ownership, unexpected message
     - Misses on A and B send allocate operations on consecutive cycles. The
       second compares against the row from before the first took the way,
       takes the same way for B, and A's fill completion finds the way loading
       B. In another search order a read right behind an allocate operation
       hit the way being taken.
   * - no ring wait before release (DR-01)
     - write-buffer release
     - X is in write-buffer slot s. A read of X is served with s, but its
       data is late. The swap of X is served and acknowledged, no record
       exists yet, and s is released. The read data then returns s.
   * - no ring admission limit
     - ring overflow
     - As in the counterexample above.
   * - a later update does not wait on the line table
     - update read value
     - A newer write of X is in the line table when the swap of X's earlier
       write enters without waiting and replaces the table entry. The write's
       read no longer matches the table, and the swap, whose read can be
       served before the write, would compare against the old value and win.
   * - swap without compare (rule 5)
     - read data
     - X is written twice and the swap of the first write is applied anyway.
       A later read of X returns the PPA of the overwritten write.
   * - second write-back allowed (DR-04)
     - order
     - Write-back W1 of A starts with X's first value, X is written again
       and W2 starts with the second. The directory takes W2's image and then
       W1's, so it ends on the older image.
   * - clean before directory update
     - clean means flushed, read data
     - The program of A's write-back completes and the way is made clean
       before mm_gtd records the new location. A read on B evicts A, a read of
       X reloads A from the old location, and it returns X's value from
       before the write.
   * - dirty bit cleared at write-back completion
     - clean means flushed
     - An update lands after the write-back has read the slot. Completion
       clears the dirty bit, so the page is clean but differs from its image.

For the second write-back and the early clean, the clean-page checks fail
first. We removed them in a further copy to show that the order and data checks
also catch those two faults.

Cases for directed tests
------------------------

Each case runs mm_xlt and mm_mshr with the DRAM model under test control. The
set holds one way unless the case says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - case
     - stimulus
     - expected
   * - 1
     - Read X. Hold the R data of its DRAM read. Write Y so that B's miss
       takes A's clean way.
     - The fill of B does not write the slot until X's read data has
       returned. The read of X returns X's entry.
   * - 2
     - Read X on resident A, then a miss to B that takes A's way, issued so
       that the allocate operation follows the lookup by one cycle. Hold the
       lookup's R data.
     - The fill waits for that lookup as well. The read of X returns X's
       entry.
   * - 3
     - Allocate B into A's way with a request for X one cycle behind the
       allocate operation.
     - The request for X misses and reloads A. No request hits a way in
       LOADING for another page.
   * - 4
     - Hold the R data of one lookup and run updates from two other
       requesters until the ring is full.
     - Request ready drops, nothing overflows, and traffic resumes when the
       held read returns.
   * - 5
     - X in write-buffer slot s. Read X and let its read be served, holding
       its R data. Complete the swap of X (write acknowledged).
     - The release of s waits until the read of X has returned and its
       read-page-from-write-buffer descriptor was sent.
   * - 6
     - Write X (slot s2) and hold its DRAM write. Send the swap of X's earlier
       slot s1.
     - The swap waits for the line, then fails. X ends at s2, and each update
       returns the entry that preceded it.
   * - 7
     - Write X twice. Swap the first write after the second write completed.
     - The swap fails and X stays at the second write's slot.
   * - 8
     - Dirty A, start its write-back, write X during it, then raise the dirty
       threshold and a checkpoint.
     - No second write-back of A starts while the first is in flight. A stays
       dirty, the next write-back stores the newer image, and after eviction
       a read of X returns the newest value.
   * - 9
     - Complete the program of A's write-back and hold the directory update.
       Miss on B, which needs A's way.
     - A's way stays WRITING until the directory update has been made, and
       the later reload of A reads the new location.
   * - 10
     - Start A's write-back, let it read the slot, then write X before the
       program completes.
     - A is dirty after the write-back completes and is written back again
       before it can be evicted.
