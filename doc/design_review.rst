Design review
=============

Each row is a case that broke the plan, with its severity, what was changed,
and the test, run or proof that covers it. A proof is named by its task in the
verification document, "Ermine-DPAS verification", section "Formal proofs".
Rows whose test has not been run on the current RTL say so, and are also in the
known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A flip in the slot, row, ISN or valid field of a row's sideband made the
       checker find the row dead, the drain dropped it and then waited for it
       forever.
     - High
     - Sideband parity is checked every cycle. Records never trust the row's
       own fields, because the checker names every record's row from the issue
       history by its fixed delay. The drain compares every arriving row with
       the history and reports a missing row in the cycle it should arrive.
     - Drain unit test (lost-row records). Top-level test ``fault_transient``
       flips the valid bit, a slot bit and a data field of live rows'
       sidebands, and every one ends corrected.
   * - 2
     - Copies issued before a restart stayed live, so a later failure of one
       of them restarted forward and skipped rows, and one B bank flip poisoned
       a whole instruction.
     - High
     - A restart kills every history entry from the restart row to the
       youngest in the same cycle, and the entry presented in the next cycle.
     - Sequencer unit test (restart kills the history). Top-level test
       ``fault_transient`` flips the B bank in use, and each ends corrected
       with one replay and no poison.
   * - 3
     - The failing row could reach the drain before its restart took effect
       and be written with poison clear.
     - High
     - Every row carries a failed bit. The drain accepts two cycles after
       arrival, when the checker's decision is in the history, and drops a
       failed row unless it is poisoned.
     - Drain unit test (failed rows dropped). ``fault_transient`` flips cell
       results and the flags path of live rows. ``review_stage7`` flips the
       step controls of stage 7's last step, so each flip is first seen at the
       last check, and every row must come back exact within 48 cycles.
   * - 4
     - Acting only on the oldest failing row let a younger failing row leave as
       good data.
     - High
     - The checker restarts at the oldest failing row whose slot was not
       replayed, poisons every older failing row, and lets younger ones die by
       the restart. With no candidate it poisons them all.
     - Sequencer unit test (the same-cycle pair of a replayed row at stage 7
       and a new row at stage 0, records injected at the history taps).
   * - 5
     - A flip in a preload mark loaded the wrong B, or none, with no
       detection.
     - High
     - Each bank keeps the slot it was loaded for under parity, and every row
       compares it with its own slot.
     - Staging unit test (preload lands in the right bank with its tag).
       ``review_preload`` flips the preload slot, bank and valid fields, the
       bank slot tags and their parity at the top, and every flip ends in a
       replay with exact beats.
   * - 6
     - A packet whose TLAST disagreed with the command's count shifted every
       later instruction.
     - High
     - Each port realigns on TLAST, the instruction is poisoned by its slot
       poison bit, and a protocol-error bit is set. A C packet sent for a
       C = 0 command could still shift later instructions, so operand packets
       now carry the command's tag in TID, and a packet with another tag is
       dropped as a stray.
     - Top-level test ``proto_errors`` and the staging unit test. Proof
       ``port`` (done, long, short and stray events, beats of another tag
       never written).
   * - 7
     - The replay budget left out steps and missed 48 cycles at L = 5.
     - High
     - L = 4 in both cells, the preload is sent with the restart row, and the
       budget counts every step (42 cycles for LP).
     - ``fault_transient`` and ``dp_fault_transient`` measure every replay
       against 48 cycles, and ``make faults`` reports the worst replay of each
       build.
   * - 8
     - Eight slots could not hold 97% of peak in the DP build.
     - High
     - Ten slots, hold RAMs of 80 rows.
     - Top-level tests ``rate`` and ``dp_rate``, each over 1,000
       back-to-back repeat-8 instructions against 97% of peak.
   * - 9
     - A flip in a hold RAM cannot be corrected by replay, which rereads it.
     - Medium
     - None to the design, because parity is what the requirements specify for
       held operands. The interface document lists which storage is
       correctable.
     - ``fault_hold`` flips A and C hold RAM rows and held B store entries,
       and every row that reads them leaves poisoned and logged.
   * - 10
     - The LP held B store exceeded the 4,096-bit macro threshold.
     - Low
     - Two half-lane flop arrays of 2,880 bits per stage.
     - ``make synth-lp_stage`` reports the macros of the LP stage part, which
       must be none.
   * - 11
     - A DP stage wrapper at 4 lanes was over the cell limit for one layout.
     - Medium
     - Lay out the control part ``erm_ctl`` at full size and the LP and DP
       stage parts at one lane each, from one configuration and SDC.
     - ``make pnr-lp_stage`` and ``make pnr-dp_stage`` (both stage parts
       routed at one lane) and ``make pnr-ctl``.
   * - 12
     - The result port register sits after the last check.
     - Low
     - None in the block, because the port is driven from flops and a beat
       stays one cycle in the register. Row 32 closes the gap at the
       receiver.
     - ``make faults`` prints the register's share of the misses.
   * - 13
     - A replay cleared the poison of a misframed or illegal instruction, whose
       reissued rows then left as good data.
     - High
     - The slot keeps a poison bit in its record (voted since row 21), set by
       framing and command errors and cleared only when the slot is freed.
       Every issued copy takes it.
     - Sequencer unit test, which checks the poison of every issued copy,
       replays included. ``review_slot_poison`` replays across a misframed and
       an illegal instruction at the top, and their rows stay poisoned.
   * - 14
     - A row lost during a replay hung the result port, because a second
       failure meant no second replay and no copy existed to flow on.
     - High
     - A lost row is reported by the drain's arrival check like any other
       detection. In a replayed slot the history entry is poisoned and the
       drain writes a poisoned beat in the row's place and moves on.
     - Drain unit test (lost row in a replayed slot).
   * - 15
     - One sideband flip restarted at the drain's expected row, marked the
       wrong slot replayed, was seen again at the next stage and poisoned a good
       row, and the damaged row was reissued long after 48 cycles.
     - High
     - Records are matched to their row through the issue history by the
       check point's fixed delay, so the restart goes to the damaged row
       itself, and later records of the killed copy are ignored.
     - Sequencer unit test (records at chosen taps) and ``fault_transient``
       (sideband flips restart at the hit row and must end corrected within
       48 cycles).
   * - 16
     - Command fields had no protection between the command port and issue, so
       a flip in a waiting command's modes was silent.
     - High
     - Parity over the queued command bits, checked when the command is
       decoded. A mismatch poisons the instruction. The key of the command
       and the slot record are voted instead (rows 21 and 28).
     - Sequencer unit test (phases ``cmdparity`` and ``cmdflip``).
   * - 17
     - A flip in the sequencer's issue pointer, slot tail or credit count, or
       in the drain's expected row, hung the result port or reordered rows,
       and parity alone could only report it, because no other state holds
       these values.
     - High
     - The control state of the sequencer and the drain is kept in three
       copies, voted every cycle. A repair counts as a corrected error and is
       not logged.
     - Sequencer and drain unit tests flip every voted bit. ``review_ctl_state``
       flips one copy of every bit at the top in mid-traffic, with every beat
       exact. Proofs ``seq`` ``small_vote`` and ``drain`` ``small_port`` (the
       copies agree without an upset).
   * - 18
     - The flags of a beat poisoned at the result FIFO read had already been
       ORed into the TUSER flags of later beats of its instruction.
     - Medium
     - The FIFO keeps each row's own flags, and the instruction's flags are
       accumulated as a beat loads the output register.
     - Drain unit test and ``review_fifo``.
   * - 19
     - A flip in the DP multiplier's registered multiplicand or a Booth digit
       changes the product by a multiple of 3 whenever the other operand is one,
       and the residue check misses it.
     - High
     - Parity over the multiplier's M1 and M2 registers beside the residue.
     - ``unit-mul_dp`` flips every multiplier register bit and fails on an
       escape. Proof ``mul_dp`` (parity checks silent without an upset).
   * - 20
     - A flip in the drain's slot table (the last row or tag of a slot) hung
       the result port on a row that was never issued, or put TLAST early and
       dropped the rest of the instruction, because parity could only report
       the entry as wrong.
     - High
     - Every entry is held in three copies with a parity bit each. A parity
       error or a disagreement poisons the instruction's remaining rows and is
       logged as type 15, and the row count and tag come from the vote, or
       from a copy with good parity when the parity fails, so two flips in
       one entry still give the right count.
     - Drain unit test (every bit of every entry flipped once in traffic).
       ``review_drain_table`` and ``dp_review_drain_table`` at the top.
   * - 21
     - A flip in a sequencer slot record (row count, credits, fill state) is
       used in the cycle it is read, so a parity check came too late. A
       flipped row count hung the drain, and a flipped credit bit took
       credits twice or never.
     - High
     - The slot records are kept in three voted copies like the rest of the
       sequencer's control state. A repair is counted as corrected.
     - Sequencer unit test (every slot record bit flipped).
       ``review_slot_records`` and ``dp_review_slot_records`` at the top.
       Proof ``seq`` ``small_vote``.
   * - 22
     - After an issue history parity error the replayed row left 52 cycles
       after the detection. In an idle gap the restart named a row that had
       not been issued yet and waited for its operands, and a row accepted by
       the drain in the cycle of the error was restarted again.
     - Medium
     - When the drain waits for exactly the row the sequencer issues next, no
       copy is in flight, so the history is only cleared. Otherwise the
       restart is registered one cycle later, after the drain has moved on.
       The checker's own state is voted.
     - Sequencer unit test (phase ``histsweep``, a history error at every
       cycle of a sweep, replay against 48 cycles).
   * - 23
     - With ``CTRL.enable`` cleared, each operand port took one beat of the
       first instruction that had not been accepted, because the register
       slice's ready did not count the beat it held.
     - Medium
     - Every beat is framed in the cycle it is taken, and the port is ready
       only while the fill pointer names an accepted instruction that still
       needs beats. The slice behind the framing only delays the write.
     - Staging unit test. ``review_enable`` and ``dp_review_enable`` at the
       top. Proof ``port`` (ready only with a valid pointer and run).
   * - 24
     - A flip in the B beat routing or an operand port's framing state wrote
       a good beat to the wrong bank slice or ended a packet early, with no
       check to see it.
     - High
     - The framing state, the routing registers and the slice's write bit
       and address are kept in three voted copies.
     - Staging unit test (every control bit flipped). ``review_b_route``,
       ``review_framing`` and their DP twins at the top. Proof ``port`` (no
       vote error without an upset).
   * - 25
     - One upset flop in the reset synchronizer reset the block in the middle
       of traffic.
     - Medium
     - Three synchronizer chains, cleared directly by the reset input and
       voted, so one upset neither asserts nor holds the internal reset.
     - Staging unit test. ``review_rst_sync`` and ``dp_review_rst_sync`` at
       the top.
   * - 26
     - A flip that set a stage's failed bit in the multiplier steps made no
       record, so the drain refused the row and nothing restarted it.
     - High
     - The failed bit is held with its complement. The row's failed bit is
       taken from one copy and the flags parity from the other, so either
       flip is a flags parity error (type 11) at the next stage or the drain.
     - ``review_stage_failed`` and ``dp_review_stage_failed`` at the top.
   * - 27
     - Synthesis merges register copies that load the same value, so the
       three voted copies would become one set of flops.
     - High
     - Every block that loads voted copies carries the keep attribute.
     - ``make synth-ctl`` counts a flop for every bit of every copy of the 12
       voted registers in the netlist and fails on a missing one.
       ``make synth-keep-check`` removes the attribute in a copy of the RTL
       and shows that the count then fails.
   * - 28
     - A flip in the tag of a queued command failed the command's parity,
       but the fill pointers kept the flipped tag, so every operand packet of
       the instruction was dropped as a stray and the block stopped. A flipped
       row count or C = 0 bit would have taken the wrong number of beats or
       the next instruction's C packet.
     - High
     - The tag, row count and C = 0 bit of every queued command are kept with
       the sequencer's voted control state and repaired in place. The other
       command bits keep their parity, which poisons the instruction and logs
       type 15, while its packets are still taken by the right tag and count.
     - Sequencer unit test (phase ``cmdflip``, every command bit and the
       parity bit) and the sequencer checker's key assertions.
       ``review_slot_records`` and ``dp_review_slot_records`` at the top.
       Proof ``seq`` ``small_own`` (the command's rows and tag reach its
       slot).
   * - 29
     - A row that arrived failed after its record was lost beside an earlier
       fault, or a row copy that no check could see after two upsets, left
       the drain waiting for it for ever.
     - High
     - The drain makes the missing record itself (type 12) for a failed row
       that the history does not mark poisoned. A row that was issued and is
       not accepted within 88 cycles (the history depth plus the replay limit)
       leaves poisoned in its own place, is logged as type 16 and counted as
       uncorrected, and the rows after it are restarted in order. The wait
       counts only while the expected row has been issued (row 33 gives the
       case of every slot issued).
     - ``unit-drain_wait`` (lost records and lost rows, single faults within
       88 cycles) and ``unit-drain``. ``review_regs`` stalls the result port
       with every slot issued.
   * - 30
     - After an issue history error the drain could accept the last issued
       row in the same cycle, and the delayed restart then named the row the
       sequencer had not issued yet, which poisoned a good row and logged an
       error for it.
     - Medium
     - The delayed restart is dropped when the row the drain waits for is the
       sequencer's next row, and the slot keeps its replay.
     - Sequencer unit test (phase ``histsweep`` at seeds 1 to 20).
   * - 31
     - In the DP adder a flip of the P1 product pair that clears a bit above a
       small product makes the sum wrap by 2^168, which leaves the P2 residue
       unchanged at even positions, so the fault was seen a stage late as a
       rounding error.
     - Low
     - The three sign positions of the sum must be zero at P2, so the flip is
       an adder residue error (type 8) at the adder.
     - ``unit-cell_dp``, which fails unless a flip of its two small-product
       operations is caught by the sign positions.
   * - 32
     - The result port register sits after the last check of the block (row
       12), so a flip there left with its beat as good data.
     - Medium
     - Every beat carries its parity in TUSER. The data byte parity is the one
       stage 7 made, carried through the FIFO and the output register and
       never made again, and ``upar`` is made in the cycle of the drain's last
       check so that it covers the poison bit. The receiver must treat a beat
       whose parity does not match as poisoned. Row 35 adds TLAST.
     - The result sink checks the parity of every beat in every top-level
       test. The fault campaign counts a flip of the output register as
       detected only when that check sees it (``top-run-faults_short_dp``,
       ``fault-full-dp``).
   * - 33
     - With all ten slots issued the issue pointer wraps onto row 0 of the
       oldest slot, so the drain took a lost copy of that row for a row not yet
       issued and waited for it without a bound.
     - Medium
     - The drain keeps two voted counts fed by the credit take: instructions
       started and not retired, and instructions started and not taken whole.
       With every slot started and one still open, the expected row counts as
       issued and the wait runs. With every instruction taken whole the drain
       waits for the next command, and the wait does not count.
     - ``unit-drain_wait``, phases "lost row 0 with every slot issued" (given
       up after 88 cycles, logged as type 16, the rows after it reissued) and
       "port stall with every slot taken" (no timeout in a long port stall).
       The drain proofs (depth 12) do not reach the timeout.
   * - 34
     - The control part for synthesis and layout was a wrapper that repeated
       the top's wiring, so a change to the top could leave the laid-out part
       different from the block, and the wrapper lacked the reset
       synchronizer.
     - Medium
     - The control part is the RTL module ``erm_ctl``, instantiated by
       ``erm_dpas`` as ``u_ctl`` beside the stage array, and used directly by
       the ``ctl`` synthesis and layout part.
     - Every test of ``erm_dpas`` runs ``erm_ctl``. ``make gate-reset``
       resets its netlist from an unknown state, ``make gate-ctl`` runs
       the DP netlist beside the RTL in ``dp_directed``, and ``make
       gate-rows`` compares the stage 0 rows of both in Icarus.
   * - 35
     - The beat parity in TUSER left TLAST out, and the retire read TLAST and
       the slot from the output register. One flip of TLAST misframed an
       instruction at the writeback unseen, and one flip of the retire valid
       or slot, there or in the result FIFO word, freed a slot early, freed the
       wrong one or never freed it.
     - High
     - ``upar`` covers TLAST. The drain walks its slot table a second time as
       beats enter the output register, so row, tag, TLAST and the retire slot
       come from voted state and the table, never from the stored beat. The
       retire's TLAST and slot are voted copies.
     - ``review_out_last`` and ``review_retire`` with their DP twins,
       ``unit-drain`` (every bit of each retire copy flipped at three places,
       stored TLAST and slot flips in the FIFO), ``unit-drain_wait`` (retire
       flips with the sequencer and registers), proof ``drain`` ``small_port``
       (``upar`` over TLAST).
   * - 36
     - ``m_r_tuser`` and ``m_r_tlast`` were unknown out of reset, so a
       netlist started from X did not leave reset with every control output
       known.
     - Low
     - The TUSER and TLAST bits of the output register have the asynchronous
       reset. The data bits do not.
     - The result sink checks both ports at zero from reset to the first beat
       in every top-level test. ``make gate-reset`` reads every output of the
       control part.
   * - 37
     - The fault tests switched every checker off around a flip, covers
       included, so six covers that only a flip reaches were never hit, and
       two sequencer covers had no test.
     - Low
     - Only assertions are switched off around a flip, and the covers keep
       counting. The sequencer test has a phase for each of its two covers.
       ``c_failed_dropped`` needs two upsets and is listed with its reason.
     - ``make coverage`` (verification document, section "Cover points").
   * - 38
     - The campaigns kept the result port ready, so no flip landed in a row
       waiting in the result FIFO.
     - Medium
     - Every fourth trial stalls the result port in half the cycles, and the
       report gives the FIFO's and the output register's share.
     - ``top-run-faults_short_lp``, ``top-run-faults_short_dp`` and ``make
       faults``. The stalled FIFO flips of the DP runs all landed in unused
       words, so the FIFO's read parity is still not measured by a campaign.
   * - 39
     - A sampled cell test passed with a residue check tied off, so it was not
       known whether the tests see every check of the lane cells.
     - Medium
     - Every check point of both cells is tied off on a copy, and the cell
       testbenches force one bit inside each step that no register flip
       isolates.
     - ``make probes`` (verification document, section "Check-point
       probes"). Five checks are never the only detector of a single fault
       and are listed with their reasons.
   * - 40
     - In a stage part ``rst_n`` is the control part's synchronized reset, but
       the SDC made it a false path, so its recovery and removal at the stage
       registers were never timed.
     - Medium
     - A stage part's ``rst_n`` has input delays like its other inputs, and
       recovery and removal are reported after routing at both corners.
     - ``make pnr`` (``syn/pnr_check.py`` fails on a missing or negative
       figure).
   * - 41
     - The symmetry proof ran one stage, so the A skew between stages, the
       partial chain and the deskew of more than one stage were outside it.
     - Medium
     - Lane and row symmetry are also proved on two copies at two stages by two
       lanes.
     - Proofs ``sym`` ``column2_prove`` and ``row2_prove`` (depth 34). A
       planted fault in the partial chain into stage 1 fails
       ``column2_prove`` and no one-stage proof.
