..
   ===========================================================================
   design_review.rst
   Review findings on the architecture and their fixes
   ===========================================================================

##################################
Ivinghoe-MIMO Design Review Record
##################################

1. Scope
========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan against the
requirements found further cases, which are recorded in section 3. Each row
names the fix and the test or run that covers it. A row whose test does not
yet exist says so.

Severity is high for data corruption, a hang or a lost slot, and medium for a
degraded but recoverable outcome.

2. First Review
===============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - DDDSU frame. The downlink of slot 5 reaches the array before the last
       uplink symbols of slot 4. With one active bank the swap happens at that
       downlink symbol, and the late uplink symbols of slot 4 leave as zeros.
     - high
     - Each stream keeps its own bank pointer and swaps at its own first
       symbol of a new slot. A bank is rewritten only when neither stream can
       still use it.
     - not yet covered
   * - 2
     - Slot n+1 is late. Its swap never happens, and a rule that holds slot
       n+2 back until the swap to n+1 blocks every later slot.
     - high
     - A late decision abandons the late slot, clears its bank and hands it to
       the next queued slot at once.
     - not yet covered
   * - 3
     - A slot with no symbols never triggers a swap, so the next slot is
       declared late, and the weights-only build stops after two slots.
     - high
     - The end-of-slot descriptor declares the symbol counts of each
       direction, and a bank is freed when each direction has passed its count
       or begun a later slot.
     - not yet covered
   * - 4
     - The last group of a slot waits for group 0 of the next slot before its
       solve runs, so the engine deadlocks at the end of every slot.
     - high
     - The engine drains whenever the next group cannot start, so solve(g)
       runs alone once its factorization is done.
     - not yet covered
   * - 5
     - With 1.5 symbols each of downlink lead and uplink lag, about 144,800
       cycles remain for a slot's weights, less than 68 x 2,400.
     - medium
     - The tolerated lead plus lag is specified, and the engine aims at about
       1,800 cycles per group.
     - not yet covered
   * - 6
     - A downlink symbol that loses its tail never gets ``tlast``, and
       whole-symbol arbitration holds the uplink for many symbols.
     - medium
     - A programmable symbol watchdog completes the open symbol with zeros,
       releases the array and logs a length error.
     - not yet covered
   * - 7
     - A bad range on the end-of-slot descriptor is rejected, the slot never
       closes and a whole slot of good weights is discarded as late.
     - medium
     - A rejected end-of-slot descriptor still closes its slot, and an accepted
       descriptor for a later slot closes any open slot.
     - not yet covered
   * - 8
     - The layout preset carries about 190 real multipliers and exceeds what
       the flow can route on a 24 GB machine in one piece.
     - high
     - ``make pnr`` lays out unit by unit, and a unit still over 40,000 cells
       as its repeated slice, with cell counts checked before routing.
     - not yet run

3. Second Reading
=================

The cases below were found by a second reading of the plan. Each held for
the plan as written.

.. list-table:: Second reading findings
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 9
     - Bank A serves slot n and slot n+1 is late, so A stays in force. Bank B
       is handed to n+2 and completes well before n+1 ends. Both streams have
       begun a slot later than n, so A counts as free, and a queued n+3 is
       written into A while symbols of n+1 still read it.
     - high
     - A bank that serves a late slot is held until both streams have
       finished that slot (Interface Specification, section 5.3).
     - not yet covered
   * - 10
     - Groups 30 and 31 arrive merged. With order checks that compare only
       against the expected group, every later group is either muted forever
       or the rest of the slot is lost.
     - high
     - The ingest compares the arriving slot and group with the expected one,
       mutes skipped groups and keeps the arrival, and drains an earlier
       arrival without advancing the job (section 5.4).
     - not yet covered
   * - 11
     - After a downlink-only slot the uplink pointer still names the bank of
       an older slot. If the next slot is late, the uplink keeps that bank,
       which has already been cleared and rewritten.
     - high
     - Both streams of a late slot are served from the bank of the latest
       complete slot that either stream has started (section 5.2).
     - not yet covered
   * - 12
     - While downlink lead and uplink lag overlap at 16 layers, both streams
       need more array time than a symbol period, and whole-symbol
       arbitration of paced streams starves one of them, so the stated
       four-symbol tolerance fails.
     - high
     - Arbitration and buffering of the apply array, and the tolerance derived
       from the array load (section 7).
     - not yet covered
   * - 13
     - A core reset clears the core half of the register bridge while a
       request it accepted is still unanswered, so the bus master waits for a
       response forever.
     - high
     - The bus half answers every accepted but unanswered request with SLVERR
       when it sees the core reset, and discards a later core response
       (section 6).
     - not yet covered
   * - 14
     - The SINR estimate S / (P - S) takes P from the output power, which is
       dominated by the random power of QAM data, so at 30 dB the estimate is
       wrong by an order of magnitude.
     - medium
     - The estimate is the MMSE SINR from the gains mu and 1 - mu that the
       weight engine computes, summed over the groups of the serving bank
       (section 7.5).
     - not yet covered
