Design review
=============

Each row is a case found in the design review, with its severity, how the
design handles it, and the test, run or proof that closes it. A proof is named
by its task in the verification document, "Ermine-DPAS verification", section
"Formal proofs". A row whose closing run has not passed says so, and the item
is also in the README's known issues.

===  ========================================  ========  ==========================================  =======================================
Row  Case                                      Severity  Design                                      Closed by
===  ========================================  ========  ==========================================  =======================================
1    A flip in the slot, row, ISN or valid     High      Sideband parity is checked every cycle.     Drain unit test (lost-row records).
     field of a row's sideband makes the                 The checker names the row of a record from  ``fault_transient`` (sideband valid,
     checker find the row dead, and the drain            the issue history by its fixed delay, and   slot and data flips end corrected).
     drops it and then waits for it for ever.            the drain reports a missing row in the
                                                         cycle it should arrive.
2    Copies issued before a restart stay       High      A restart kills every history entry from    Sequencer unit test (phase
     live, so a later failure of one of them             the restart row to the youngest in the      ``restart``). ``fault_transient`` (B
     restarts forward and skips rows, and one            same cycle, and the entry presented in the  bank flips end corrected with one
     B bank flip poisons a whole instruction.            next cycle.                                 replay).
3    The failing row can reach the drain       High      Every row carries a failed bit. The drain   Drain unit test (failed rows dropped).
     before its restart takes effect and be              accepts two cycles after arrival, when the  ``fault_transient`` (cell result and
     written with poison clear.                          checker's decision is in the history, and   flags path flips). ``review_stage7``
                                                         drops a failed row unless it is poisoned.   (flips seen only by the last check,
                                                                                                     replayed within the limit).
4    Acting only on the oldest failing row     High      The checker restarts at the oldest failing  Sequencer unit test (phase ``pair``, a
     lets a younger failing row leave as good            row whose slot was not replayed, poisons    replayed row at stage 7 and a new row
     data.                                               every older failing row, and lets younger   at stage 0 failing in the same cycle).
                                                         ones die by the restart. With no candidate
                                                         it poisons them all.
5    A flip in a preload mark loads the wrong  High      Each bank keeps the slot it was loaded for  Staging unit test (preload into the
     B, or none, unseen.                                 under parity, and every row compares it     right bank with its tag).
                                                         with its own slot.                          ``review_preload`` (preload field and
                                                                                                     bank tag flips end in a replay with
                                                                                                     exact beats).
6    A packet whose TLAST disagrees with the   High      Each port realigns on TLAST, poisons the    ``proto_errors`` and the staging unit
     command's count, or a C packet sent for             instruction through its slot poison bit     test. Proof ``port`` (done, long, short
     a C = 0 command, shifts every later                 and sets a protocol error bit. Operand      and stray events, beats of another tag
     instruction.                                        packets carry the command's tag in TID,     never written).
                                                         and a packet with another tag is dropped
                                                         as a stray.
7    A replay budget that leaves out steps     High      L = 4 in both cells, the preload is sent    ``fault_transient`` and
     misses 48 cycles at L = 5.                          with the restart row, and the budget        ``dp_fault_transient`` hold every
                                                         counts every step.                          replay to the limit.
8    Eight slots cannot hold 97% of peak in    High      Ten slots and hold RAMs of 80 rows.         ``rate`` and ``dp_rate`` (97% of peak).
     the DP build.
9    A flip in a hold RAM cannot be corrected  Medium    No change, because the requirements         ``fault_hold`` (every row that reads a
     by a replay, which rereads it.                      specify parity for held operands. The       flipped entry leaves poisoned and
                                                         interface document lists which storage is   logged).
                                                         correctable.
10   The LP held B store is over the           Low       Two half-lane flop arrays of 2,880 bits     ``make synth-lp_stage``, whose report
     4,096-bit macro threshold.                          per stage.                                  check fails on any macro in a stage
                                                                                                     or lane cell part.
11   A DP stage part at 4 lanes is over the    Medium    The control part ``erm_ctl`` is laid out    ``make pnr-ctl``, ``make pnr-lp_stage``
     cell limit of one layout.                           at 4 lanes and the LP and DP stage parts    and ``make pnr-dp_stage``, each routed
                                                         at one lane each, from one configuration    with no DRC violation and positive
                                                         and SDC.                                    slack at both corners.
12   The result port register sits after the   Low       No change in the block, because the port    ``make faults`` prints the register's
     last check.                                         is driven from flops and a beat stays one   share of the misses.
                                                         cycle in the register. Row 32 closes the
                                                         case at the receiver.
13   A replay clears the poison of a           High      The slot record keeps a voted poison bit,   Sequencer unit test (poison of every
     misframed or illegal instruction, whose             set by framing and command errors and       issued copy, replays included).
     reissued rows then leave as good data.              cleared only when the slot is freed, and    ``review_slot_poison``.
                                                         every issued copy takes it.
14   A row lost during a replay hangs the      High      The drain's arrival check reports a lost    Drain unit test (lost row in a replayed
     result port, because a second failure               row like any other detection. In a          slot).
     means no second replay and no copy                  replayed slot the history entry is
     exists to flow on.                                  poisoned, and the drain writes a poisoned
                                                         beat in the row's place and moves on.
15   One sideband flip restarts at the         High      Records are matched to their row through    Sequencer unit test (records at chosen
     drain's expected row, marks the wrong               the issue history by the fixed delay of     taps). ``fault_transient`` (restart at
     slot replayed, is seen again at the next            the check point, so the restart goes to     the hit row).
     stage and poisons a good row, and the               the damaged row itself, and later records
     damaged row is reissued far past the                of the killed copy are ignored.
     replay limit.
16   A flip in the modes of a waiting command  High      Parity over the queued command bits,        Sequencer unit test (phases
     is silent, because nothing protects the             checked when the command is decoded. A      ``cmdparity`` and ``cmdflip``).
     command fields between the port and                 mismatch poisons the instruction. The key
     issue.                                              of the command and the slot record are
                                                         voted instead (rows 21 and 28).
17   A flip in the sequencer's issue pointer,  High      The control state of the sequencer and the  Sequencer and drain unit tests (every
     slot tail or credit count, or in the                drain is kept in three copies, voted every  voted bit flipped).
     drain's expected row, hangs the result              cycle. A repair counts as a corrected       ``review_ctl_state``. Proofs ``seq``
     port or reorders rows, and parity can               error and is not logged.                    ``small_vote`` and ``drain``
     only report it, because no other state                                                          ``small_port``.
     holds these values.
18   The flags of a beat poisoned at the       Medium    The FIFO keeps each row's own flags, and    Drain unit test and ``review_fifo``.
     result FIFO read are already ORed into              the instruction's flags are accumulated as
     the TUSER flags of later beats of its               a beat loads the output register.
     instruction.
19   A flip in the DP multiplier's registered  High      Parity over the multiplier's M1 and M2      ``unit-mul_dp`` (every register bit
     multiplicand or a Booth digit changes               registers beside the residue.               flipped, an escape fails). Proof
     the product by a multiple of 3 whenever                                                         ``mul_dp``.
     the other operand is one, which the
     residue check misses.
20   A flip in the drain's slot table (the     High      Every entry is held in three copies with a  Drain unit test (every bit of every
     last row or tag of a slot) hangs the                parity bit each. A parity error or a        entry flipped once, then twice).
     result port on a row that was never                 disagreement poisons the remaining rows     ``review_drain_table`` and
     issued, or puts TLAST early and drops               and is logged as type 15, and the row       ``dp_review_drain_table``.
     the rest of the instruction.                        count and tag come from the vote or from a
                                                         copy with good parity.
21   A flip in a sequencer slot record (row    High      The slot records are kept in three voted    Sequencer unit test (every slot record
     count, credits, fill state) is used in              copies like the rest of the sequencer's     bit flipped). ``review_slot_records``
     the cycle it is read, too early for a               control state, and a repair counts as       and ``dp_review_slot_records``. Proof
     parity check. A flipped row count hangs             corrected.                                  ``seq`` ``small_vote``.
     the drain, and a flipped credit bit
     takes credits twice or never.
22   After an issue history parity error, a    Medium    When the drain waits for exactly the row    Sequencer unit test (phase
     restart in an idle gap names a row not              the sequencer issues next, no copy is in    ``histsweep``, a history error at every
     yet issued and waits for its operands,              flight, and the history is only cleared.    cycle of a sweep, replay held to the
     and a row that the drain accepts in the             Otherwise the restart is registered one     limit).
     cycle of the error is restarted again,              cycle later, after the drain has moved on.
     so the replay misses the limit.                     The checker's own state is voted.
23   With ``CTRL.enable`` clear, each operand  Medium    Every beat is framed in the cycle it is     Staging unit test. ``review_enable``
     port takes one beat of the first                    taken, and a port is ready only while its   and ``dp_review_enable``. Proof
     instruction not yet accepted, because               fill pointer names an accepted instruction  ``port`` (ready only with a valid
     the ready of the register slice does not            that still needs beats. The slice behind    pointer and ``port_run``).
     count the beat it holds.                            the framing only delays the write.
24   A flip in the B beat routing or in an     High      The framing state, the routing registers    Staging unit test (every control bit
     operand port's framing state writes a               and the slice's write bit and address are   flipped). ``review_b_route``,
     good beat to the wrong bank slice or                kept in three voted copies.                 ``review_framing`` and their DP twins.
     ends a packet early, unseen.                                                                    Proof ``port``.
25   One upset flop in the reset synchronizer  Medium    Three synchronizer chains, cleared          Staging unit test. ``review_rst_sync``
     resets the block in the middle of                   directly by the reset input and voted, so   and ``dp_review_rst_sync``.
     traffic.                                            one upset neither asserts nor holds the
                                                         internal reset.
26   A flip that sets a stage's failed bit in  High      The failed bit is held with its             ``review_stage_failed`` and
     the multiplier steps makes no record, so            complement. The row takes its failed bit    ``dp_review_stage_failed``.
     the drain refuses the row and nothing               from one and the flags parity from the
     restarts it.                                        other, so either flip is a flags parity
                                                         error (type 11) at the next stage or the
                                                         drain.
27   Synthesis merges register copies that     High      Every block that loads voted copies         ``make synth-ctl`` fails on a missing
     load the same value, so the three voted             carries the keep attribute.                 flop of any copy of a voted register.
     copies become one set of flops.                                                                 ``make synth-keep-check`` removes the
                                                                                                     attribute in a copy of the RTL and must
                                                                                                     see that check fail.
28   A flip in the tag of a queued command     High      The tag, row count and C = 0 bit of every   Sequencer unit test (phase
     fails its parity, but the fill pointers             queued command are kept with the            ``cmdflip``). ``review_slot_records``
     keep the flipped tag, so every operand              sequencer's voted control state and         and ``dp_review_slot_records``. Proof
     packet of the instruction is dropped as             repaired in place. The other command bits   ``seq`` ``small_own``.
     a stray and the block stops. A flipped              keep their parity, which poisons the
     row count or C = 0 bit takes the wrong              instruction and logs type 15, while its
     number of beats or the next                         packets are still taken by the right tag
     instruction's C packet.                             and count.
29   A failed row whose record was lost        High      The drain makes the missing record itself   ``unit-drain_wait`` (lost records and
     beside an earlier fault, or a row copy              (type 12) for a failed row that the         lost rows, single faults within 88
     that no check saw after two upsets,                 history does not mark poisoned. A row that  cycles) and ``unit-drain``.
     leaves the drain waiting for it for                 was issued and is not accepted within 88    ``review_regs`` stalls the result port
     ever.                                               cycles (the history depth plus the replay   with every slot issued.
                                                         limit) leaves poisoned in its own place,
                                                         is logged as type 16 and counted as
                                                         uncorrected, and the rows after it are
                                                         restarted in order.
30   After an issue history error the drain    Medium    The delayed restart is dropped when the     Sequencer unit test (phases
     can accept the last issued row in the               row the drain waits for is the sequencer's  ``pendidle`` and ``histsweep``).
     same cycle, and the delayed restart then            next row, and the slot keeps its replay.
     names a row not yet issued, which
     poisons a good row and logs an error for
     it.
31   In the DP adder a flip of the P1 product  Low       The three sign positions of the sum must    ``unit-cell_dp``, which fails unless a
     pair that clears a bit above a small                be zero at P2, so the flip is an adder      flip is caught by the sign positions.
     product wraps the sum by 2^168, which               residue error (type 8) at the adder.
     leaves the P2 residue unchanged, so the
     fault is seen a stage late as a rounding
     error.
32   A flip in the result port register,       Medium    Every beat carries its parity in TUSER.     The sink's parity check in every
     after the last check of the block (row              The data byte parity is the one stage 7     top-level test. The campaigns count an
     12), leaves with its beat as good data.             made, carried through the FIFO and the      output register flip as detected only
                                                         output register, and ``upar`` is made in    when that check sees it.
                                                         the cycle of the drain's last check so
                                                         that it covers the poison bit. The
                                                         receiver must treat a beat with a parity
                                                         mismatch as poisoned.
33   With all ten slots issued the issue       Medium    The drain keeps two voted counts fed by     ``unit-drain_wait`` (phases ``lost row
     pointer wraps onto row 0 of the oldest              the credit take: instructions started and   0 with every slot issued`` and ``port
     slot, so the drain takes a lost copy of             not retired, and instructions started and   stall with every slot taken``). The
     that row for a row not yet issued and               not taken whole. With every slot started    drain proofs (depth 12) do not reach
     waits for it without a bound.                       and one still open, the expected row        the timeout.
                                                         counts as issued and the wait runs. With
                                                         every instruction taken whole the wait
                                                         does not count.
34   A control part for synthesis and layout   Medium    The control part is the RTL module          Every test of ``erm_dpas`` runs
     that repeats the top's wiring can differ            ``erm_ctl``, instantiated by ``erm_dpas``   ``erm_ctl``. ``make gate-reset``,
     from the block, and can leave out the               as ``u_ctl`` and used directly by the       ``make gate-ctl`` and ``make
     reset synchronizer.                                 ``ctl`` synthesis and layout part.          gate-rows`` run its netlist.
35   If ``upar`` leaves TLAST out and the      High      ``upar`` covers TLAST. The drain walks its  ``review_out_last`` and
     retire reads TLAST and the slot from the            slot table a second time as beats enter     ``review_retire`` with their DP twins.
     output register, one flip of TLAST                  the output register, so row, tag, TLAST     ``unit-drain`` (every retire field bit
     misframes an instruction unseen, and one            and the retire slot come from voted state   flipped at three places, TLAST of the
     flip of the retire valid or slot, there             and the table, never from the stored beat.  output register flipped) and
     or in the result FIFO word, frees a slot            The retire's TLAST and slot are voted       ``unit-drain_wait`` (retire field
     early, frees the wrong one or never                 copies.                                     flips). Proof ``drain`` ``small_port``.
     frees it.
36   ``m_r_tuser`` and ``m_r_tlast`` without   Low       The TUSER and TLAST bits of the output      The sink checks both ports at zero from
     reset are unknown out of reset, so a                register have the asynchronous reset, and   reset to the first beat in every
     netlist started from X does not leave               the data bits do not.                       top-level test. ``make gate-reset``.
     reset with every control output known.
37   Switching every checker off around a      Low       Only assertions are switched off around a   ``make coverage`` (verification
     flip, covers included, leaves the covers            flip. The sequencer test has a phase for    document, section "Cover points").
     that only a flip reaches unhit, and two             each of the two covers, and
     sequencer covers need a test of their               ``c_failed_dropped``, which needs two
     own.                                                upsets, is waived with its reason.
38   With the result port always ready no      Medium    Every fourth trial stalls the result port   The campaigns. The FIFO's read parity
     campaign flip lands in a row waiting in             in half the cycles, and the report gives    is tested by ``review_fifo`` and by no
     the result FIFO.                                    the share of the FIFO and of the output     campaign.
                                                         register.
39   A sampled cell test can pass with a       Medium    Every check point of both cells is tied     ``make probes`` (verification document,
     residue check tied off, so it is not                off on a copy, and the cell testbenches     section "Check-point probes"), with
     known whether the tests see every check             force one bit inside each step that no      five checks that are never the only
     of the lane cells.                                  register flip isolates.                     detector of a single fault.
40   A stage part's ``rst_n`` is the control   Medium    A stage part's ``rst_n`` has input delays   ``make pnr`` (``syn/pnr_check.py``
     part's synchronized reset, so a false               like its other inputs, and recovery and     fails on a missing or negative figure).
     path on it leaves recovery and removal              removal are reported after routing at both
     at the stage registers untimed.                     corners.
41   A one-stage symmetry proof leaves out     Medium    Lane and row symmetry are also proved on    Proofs ``sym`` ``column2_prove`` and
     the A skew between stages, the partial              two copies at two stages by two lanes.      ``row2_prove`` (depth 34). A planted
     chain and the deskew of more than one                                                           fault in the partial chain into stage 1
     stage.                                                                                          fails ``column2_prove`` and no
                                                                                                     one-stage proof.
===  ========================================  ========  ==========================================  =======================================

Stochastic rounding and INT4
----------------------------

The stochastic rounding and INT4 additions of the LP build were reviewed
against the requirements, the released design and this specification before
any RTL was written. The rows keep the names the review gave them.

====  ========================================  ========  ==========================================  =======================================
Row   Case                                      Severity  Design                                      Closed by
====  ========================================  ========  ==========================================  =======================================
SR-1  A threshold of 2^16 - r wraps to zero at  Serious   The round-up is the carry out of D + r,     ``sr_directed`` (r = 0 and r = 0xFFFF
      r = 0, so BF16 1.0 * 1.0 + 1.0 (D = 0)              a 16-bit compare of D with ~r that is not   against D = 0 and D = 0xFFFF, bit for
      rounds 2.0 up to 0x40000001 with inexact            registered. r and the partly hashed word    bit with the model). The model's
      clear, and the replay repeats it. A                 are registered with parity and checked      self-checks. The short LP campaign and
      registered complement of r would have               where they are used.                        the stage flip sweep with stochastic
      no parity.                                                                                      rows.
SR-2  The addends' sticky bits reach D through  Minor     D is taken from S' as the adder produces    ``sr_directed`` (the case's row at
      the carries of S'. BF16, C = 1.0, a0 =              it.                                         r = 0xFFFF, bit for bit with the
      1.1111111b x 2^-40, b0 = 1, a1 = 2^-60,                                                         model).
      b1 = 2^-40 gives D = 1, and a rule that
      leaves the sticky bits out gives D = 0.
SR-3  A DP command with ``sr`` clear and bit    Minor     Bits 13 and 39:24 stay reserved in the DP   The DP protocol-error test with bit 13,
      24 set was illegal in release 1.0, and              build, and the sequencer decodes them by    each of bits 24 to 39 and ``fmt`` 5.
      the first draft made it run.                        build.
SR-4  Stage and lane numbers as cell            Minor     Stage and lane enter the cell as input      ``make synth`` of the full-size LP top
      parameters give 128 different cells in              ports that ``erm_stage`` ties to            with one cell model.
      the full-size synthesis.                            constants.
====  ========================================  ========  ==========================================  =======================================

Transposed B load and block-scaled formats
------------------------------------------

The transposed B load and the block-scaled formats were reviewed against the
requirements, the plan with its new section, and the released interface and
design documents before any RTL was written. The rows keep the names the review
gave them.

====  ========================================  ========  ==========================================  =======================================
Row   Case                                      Severity  Design                                      Closed by
====  ========================================  ========  ==========================================  =======================================
BT-1  The layout changes under a packet's last  Serious   ``bt`` is captured with each beat into      ``bt_b2b`` and ``dp_bt_b2b`` (lane-
      beat. Slot 3 with ``bt`` and slot 4                 the B write's voted address beside the      major and stage-major packets back to
      without it, B packets back to back: the             slot and beat, and drives the per-lane      back with no gap, each instruction
      fill pointer moves to slot 4 at TLAST,              write enables and selects. A lane-major     issued at the earliest cycle after its
      and the write slice writes slot 3's beat            packet writes every stage at its last       B TLAST, bit for bit with the model).
      7 a cycle later with slot 4's layout,               beat, and the bound checker of the held     The held B store's margin assertion in
      as stage 7 of every lane. Parity and the            B store asserts that no preload reads an    every top-level test. The staging unit
      bank tag still match.                               entry before its last write.                test and proof ``bt``.
MX-1  The integer sum of an E2M1 or MXINT8      Serious   Such a stage has two addends, the exact     ``mx_directed`` (both cases in both
      stage breaks the per-addend window and              product sum with a fixed field top per      formats, bit for bit with the model).
      sticky rule. E2M1, A = 0x00000077, B =              format plus the scale sum, and the          The model's self-check of the review
      0x000000F7 (+36 and -36), C = 2^-60:                partial. The error bound uses n = 1.        cases.
      per product, c becomes a sticky bit and
      R = 2^-42 with inexact, while the exact
      sum is 0 and R = 2^-60 exactly.
MX-2  The integer sum loses the sign of zero.   Serious   Unpack forms "every product is a negative   ``mx_directed`` (the row in both flush
      E2M1, A = 0x88888888, B = 0x22222222,               zero" after input flush and sends it with   modes).
      C = -0 gives -0, and a plain integer sum            the sum. An MXINT8 zero product is +0.
      of 0 gives +0.
MX-3  A scale flip in the A hold RAM or the     Serious   No change to the design. Hold RAM and       ``fault_mx`` (RAM and store scale
      held B store cannot be replayed away,               store scale flips end poisoned, logged and  flips poisoned and logged, skew, bank
      because the replay rereads the same                 counted, as the interface document states   and cell flips replayed with the row of
      word, and the plan expected a correct               for those stores, and skew, bank and cell   the first issue).
      replay.                                             flips end replayed.
MX-4  The NaN-scale rule cleared invalid        Minor     A scale of 255 acts as a quiet NaN operand  ``mx_directed`` (scale 255 beside a
      where the LP rules set it. E5M2 with                of every product of the stage, and invalid  signaling NaN partial and beside
      ``mx``, XA = 255 and a signaling NaN C,             follows the LP rules unchanged.             infinity times zero).
      or +inf times 0 with XB = 255.
====  ========================================  ========  ==========================================  =======================================

The review rechecked these budgets and found them unchanged: an A hold RAM row
of 306 bits (within the 320 of its macros), a half-lane B store of 3,600 bits
(under the 4,096-bit macro threshold), the port widths and beat counts, 512 and
1,024 multiply-accumulates per cycle, field tops from about -280 to +286, B
scales read from the bank before P0 with a cycle to spare, and flips of ``bt``
or ``mx`` in the command queue, which only permute data inside a slot that is
poisoned anyway.
