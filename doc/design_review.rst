Design review findings
======================

The microarchitecture was reviewed before design work by reviewers who had only the requirements and the
plan. They worked concrete cases through the plan and reported only faults they could show with a failing
case. A second review of the plan added six more cases (S1 to S6), and the plans of the buffer SECDED feature
(E1 to E5), of the second decode engine (G1 to G3) and of confidence-weighted erasure selection (W1 to W4) had their own reviews, at the end. W5 was found by measurement after the last of these reviews. An independent review of the design as built reported four cases
(B1 to B4), of which two were found to hold. Every finding below was checked against the plan, and the plan
was fixed as the table says. The last column names the tests that cover the case, by their names in ``make
test`` (for example ``top_header_pairing`` is the top-level test
``header_pairing``).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - With the decoder disabled after reset, headers queue up while blocks are discarded without
       consuming them, so every later record carries a header several blocks old. A late header or a
       lost ``tlast`` shifts the pairing the same way.
     - high
     - Blocks are framed by ``tlast`` at all times and every framed block consumes its header. A block
       takes the newest header accepted since the previous block's first beat, older ones are stale
       and counted, and a block with several candidates is flagged.
     - ``top_header_pairing``, ``top_enable_mid_traffic`` (enable in mid-traffic with headers queued, a late header, an extra header)
   * - R2
     - Block N+1 starts 65 cycles after block N ends and writes its row 0 syndromes into the bank that
       still holds block N's, because the banks changed hands only at ``T + D0``.
     - high
     - Each block binds a syndrome bank at its first beat and every access carries it. Entries of an
       older block read as zero. A block is kept at its ``tlast`` only if the previous decode-complete
       has happened by ``T + 1``.
     - ``top_syndrome_bank_handover``
   * - R3
     - A truncated block dropped at its ``tlast`` still has bytes in flight toward its buffer while the
       buffer is being cleared, and its tail accumulates into the next block's bank.
     - high
     - The dropped block's remaining entries are squashed. Its buffer moves from filling to draining and
       is cleared only after ``T + D0``.
     - ``top_engine_busy_truncated_block``
   * - R4
     - At four Chien lanes the Chien stage is the bottleneck in every pass, so a four-pass ``L`` exceeds
       the block period.
     - high for P = 4
     - None to the engine. The latency and throughput targets belong to the default build. The
       specification gives ``L`` and the largest sustained pass count for every build.
     - ``top_p4_streams1`` (back-to-back blocks at six passes with two engines, exact ``L`` at every
       pass count), ``scheduler_p4``,
       ``engine_p4``
   * - R5
     - Bitmaps taken from each dimension's last pass report 12 rows uncorrectable for a block that a
       later column pass corrected fully.
     - medium
     - Bitmaps describe the delivered block, from nonzero flags kept on every store write and from the
       rows' lost marks.
     - ``top_bitmaps_of_delivered_block``, ``scheduler_p8``
   * - R6
     - ``L`` counted too few pass-1 rows of the next block, so decode-complete could fire while the
       corrector was still writing.
     - medium
     - ``L`` is a worst-case formula with every term, and the scheduler asserts that all passes have
       finished by ``T + L``.
     - ``scheduler_sweep`` (all 182 start phases, completion assertion on), ``top_start_phase_sweep``
   * - R7
     - A lost row's store write and a full row's pass-1 result meet on the one write port of the row
       store, and one of them is lost.
     - medium
     - The pass-1 result waits in a holding register while a lost row's write takes the port.
     - ``top_lost_row_meets_row_result``, ``ingest`` (runs of one-byte rows)
   * - R8
     - The whole ``L`` budget assumes a two-cycle read-modify-write in the corrector. Two fixes of one row
       codeword in the same 16-byte word would read the word twice and the second write would undo the
       first.
     - medium
     - Reads and writes are paired with registered read data, and same-word fixes are merged.
     - ``top_fixes_sharing_buffer_word``, ``corrector`` (two and three fixes in one word)
   * - L1
     - A block truncated after row 203 leaves rows 204 to 207 unwritten. They read as zero, are taken as
       good, and the column pass gets too few erasures.
     - high
     - The rows reached are latched at ``tlast``. Later rows are missing, marked lost and added to the
       pass-1 failure list.
     - ``top_truncated_block``, ``ingest`` (truncated block)
   * - L2
     - When a block's ``tlast`` is lost, the following block takes another drive's header.
     - high
     - Folded into R1. The newest candidate wins and older headers are stale.
     - ``top_lost_tlast_headers``
   * - L3
     - A ring change at a block boundary writes past the end of the new, smaller ring. Raw mode switched
       on with a stride sized for corrected blocks overruns the next slot.
     - high
     - Ring fields take effect when the DMA reaches the first block that captured them, with indices
       restarted. The record sits at a fixed offset past the raw block, and a short stride is refused.
     - ``top_ring_change``, ``top_raw_boundary``, ``top_commit_refused`` (short stride refused), ``dma_dvd_128``
   * - L4
     - The statistics window history is a RAM that holds random values after reset, so the first window
       sums are offset for good.
     - medium
     - A per-stream fill count in reset flops, and unwritten entries read as zero.
     - ``regs`` (window sums from a random start), ``top_errors``
   * - L5
     - One inserted byte or a false mark shifts every later row by one.
     - medium
     - Rows are indexed by their distance from the last accepted mark, rounded to whole rows.
     - ``top_slipped_bytes_and_marks``, ``ingest`` (inserted and dropped byte, missing and false mark)
   * - S1
     - A lost header makes the next block take the header of the block after it, and the pairing never
       recovers.
     - high
     - A header must be accepted no later than its block's first beat. A block without one is dropped
       and consumes no later header.
     - ``top_missing_header``
   * - S2
     - A pause of ``tvalid`` in mid-row lets a byte leave the fixed delay line before its row's pass-1
       fix is known, so a wrong byte is stored and the row's syndromes are cleared.
     - high
     - The delay line is a row FIFO. A row leaves it only after its pass-1 result has returned.
     - ``top_tvalid_pause``, ``ingest`` (200-cycle pauses)
   * - S3
     - Lost rows full of zeros have zero syndromes, so a later row pass accepts them and they are
       reported good. The column pass then loses them as erasures.
     - high
     - A lost row keeps a lost mark, fails every row pass and is reported failed until a column pass
       ends with at most ten failed columns.
     - ``top_zero_lost_rows``
   * - S4
     - Parity errors can give syndromes for which Berlekamp-Massey returns the locator 1 with register
       length 1. No root is found, the degree check passes and the word is accepted with nonzero
       syndromes.
     - high
     - The solver outputs its register length. A word is accepted only if the degree and the root count
       both equal it and ``2 L_r - f`` is within the parity count.
     - ``top_parity_rows_and_columns``, ``engine_p8`` (acceptance against the reference codec)
   * - S5
     - A row shorter than 91 bytes makes the next mark round to one row instead of two, so every later row
       is stored one row early.
     - high
     - An ignored mark is held. When the next mark comes a row or more after it, the held mark counts as
       the start of the next row.
     - ``top_short_row``, ``ingest`` (rows cut to 50 and 100 bytes)
   * - S6
     - After a ring change, software cannot tell which old slots were filled, and a consumer write meant
       for the old ring is applied to the new one.
     - medium
     - The old ring's final producer index is latched with the switch bit. Until software clears the bit,
       consumer writes for the stream are ignored and another ring change is refused.
     - ``top_commit_refused``, ``top_ring_change``, ``dma_dvd_128``, ``regs`` (ring change refused while switching)
   * - B1
     - A false mark early in a row, most often a start mark repeated on the next byte, is ignored and
       held. The true mark of the next row comes at least 137 bytes after the held mark, so the held
       mark opens the next row and every later row is stored one row late. Each row is still a valid
       row codeword and is reported good, while the columns fail.
     - high
     - The held mark is used only when its distance to the new mark lies strictly nearer a multiple of
       182 than the distance from the accepted mark. Otherwise the accepted mark decides and the held
       mark is dropped. A false mark 137 to 181 bytes into a row is accepted, and the true mark that
       follows re-anchors the row when it lies nearer the row grid of the mark before. Both compares are
       registered one beat ahead.
     - ``top_false_marks_early_in_row``, ``top_false_marks_late_in_row``, ``top_one_short_row``, ``ingest`` (false marks 1, 2, 45, 46, 100, 137,
       150, 170, 180 and 181 bytes into a row, a start mark on two consecutive bytes in either order,
       rows cut to 50, 91, 100, 120 and 136 bytes), ``framing_sweep`` (the framing rules against every
       false mark and short row of 1 to 181 bytes, and every inserted and dropped byte)
   * - B2
     - Two commits that change one stream's ring within one block period are both accepted, because
       ``RING_SWITCH`` is set only when the output reaches the first block of the new ring. The second
       switch overwrites ``OLD_PRODUCER`` with the middle ring's index and raises no interrupt, so
       software never learns that the last ring is live.
     - high
     - A commit that changes a stream's ring to one with slots makes a change pending (``RING_PENDING``).
       Every block that gets a record while it is pending carries it, and the first captures it. The
       change ends when the output reaches a carrying block. A ring change is refused while
       ``RING_SWITCH`` is set or the pending change is captured, and an uncaptured change is replaced.
     - ``top_two_ring_changes_slow_clear``, ``top_two_ring_changes_early_clear``,
       ``top_ring_change_idle_streams``, ``top_ring_change_without_slots``,
       ``top_ring_change_back_before_capture``, ``top_commit_refused``, ``regs`` (two ring commits with a
       slow clear and with a clear before the switch, a replaced change of an idle stream, rings without slots, a change back to the output's ring, a late
       carrier of an ended change), ``dma_dvd_128`` and ``dma_small_64`` (reached pulses and epochs in
       block order), ``ingest`` (carried bit and capture pulse)
   * - B3
     - A row cut short and followed by a held mark was reported to grow the release lag of the rows
       that follow it.
     - reported high, believed not to hold
     - None. The framer stores the bytes after a held mark in the current row and carries the skipped
       row in the skip count, so the release lag does not grow.
     - ``top_short_row_then_failed_last_row`` (also in the ``P = 16`` build), ``ingest`` (cut rows, hand-off checked
       at exactly ``T + D0``)
   * - B4
     - A row-start mark on the ``tlast`` beat was reported to leave one of the two rows that end there
       without a row-end record.
     - reported high, believed not to hold
     - None. An accepted mark on the ``tlast`` beat ends the current row and the row it opens in the
       same cycle, so two row-end records are written.
     - ``top_tlast_mark_truncated_block``, ``ingest`` (mark on the ``tlast`` beat of a truncated block)
   * - B5
     - The syndrome store relied on the register-file macros returning the old word when a read meets a
       write of the same word, and on the one-port macros holding their read data through write and idle
       cycles. The macros' timing libraries state neither.
     - medium
     - Every collision is forwarded around or cannot occur, and each carries an assertion. The two-port
       wrapper drops a read that meets a write of the same word. The simulation models return an
       unknown word (X in the four-state simulator, a random word in Verilator) wherever the macros
       define no read data. The write-mask polarity remains an assumption.
     - the whole regression on those models, ``storage_parts`` (undefined read data), ``sim_top_smoke``
       and ``sim_top_errors`` (unknown words as X)

Review of the changed framing and ring rules
--------------------------------------------

A further review took the rules that changed after the review above, namely the nearer-mark rule and the
re-anchor of section Framing, the ring change rules of sections Ring change and Configuration and commit,
and the memory contract of the design description. It worked concrete cases through the interface
specification and the design description only. Beat numbers count from the block's first beat (beat 0),
row starts lie on multiples of 182 unless a case says otherwise, and ``e(x)`` is the edge distance of
section Framing.

Several cases were worked and found to hold. Two false marks in one row cost only that row and the row
after it, in any order and at any distance. A one-beat block and a row-start mark on the ``tlast`` beat of
a truncated block behave as stated. A ring change and a change back, two streams changing in one commit,
a clear of ``RING_SWITCH`` that meets a switch, and carriers of an ended change that still wait in the
queue all end as section Ring change says, and the epoch bit of the design description tells the two
changes apart. The read, read, write, write pairing of the corrector and the forwarding in the column
accumulator and the corrector never use read data that the macros leave undefined.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - C1
     - A block starts with one stray byte, so the first beat carries no mark and the true start of row 0
       comes on beat 1. That mark is one byte after the first beat, so it is ignored and held, and no
       re-anchor is possible because the block has no mark ``P`` yet. The mark on beat 183 is 182 bytes
       after the held mark and 183 bytes after the first beat. Because ``e(182) = 0`` is less than
       ``e(183) = 1``, the held mark takes row 1 and beat 183 opens row 2. Every later row is stored one
       row late, true row 207 falls past the last row and the block is flagged over-length. The shifted
       rows are still row codewords and are reported good while the columns fail. Any 1 to 136 stray
       bytes ahead of row 0 do the same. The rules should lose row 0 only, as the statement that a slipped
       byte costs one or two rows promises.
     - high
     - When the first beat carries no mark, the block's first mark opens row ``round(d / 182)``, which
       re-anchors row 0 when it rounds to 0. This fixes 1 to 90 stray bytes. From 91 bytes on the mark
       cannot be told from the row 1 mark of a block whose first bytes were lost, so it opens row 1 and
       the block is shifted, as section Framing states.
     - ``ingest`` (1, 50, 90, 91, 136, 150 and 181 stray bytes), ``framing_sweep_stray`` (1 to 181 stray
       bytes, failing from 91 bytes on as section Framing states, listed as a known failure),
       ``top_stray_bytes_before_row_0``
   * - C2
     - Row ``r`` opens at ``A`` with its start mark repeated on the next byte, and row ``r`` also holds
       one inserted byte, so row ``r + 1`` starts at ``A + 183``. The repeat at ``A + 1`` is held. At
       ``A + 183`` the held mark is 182 bytes back and ``A`` is 183 bytes back, so the held mark takes row
       ``r + 1`` and the true start of row ``r + 1`` opens row ``r + 2``. The shift lasts to the end of
       the block, as in C1. A false mark at ``A + 181`` with the same inserted byte ends the same way,
       because the true mark at ``A + 183`` is not nearer the grid of ``A`` (``e(183) = e(181) = 1``),
       so it is held and wins at the next row. The marks of the first case are the same as those of row
       ``r`` cut to one byte, which the framing examples resolve in this way, so the marks alone cannot
       decide. Section Framing names only runs of short rows as a cause of shifted rows.
     - high
     - A mark now re-anchors on a tie (``e(M - P) <= e(A - P)``), which fixes the second case. The true
       mark at ``A + 183`` re-anchors row ``r + 1``, so only rows ``r`` and ``r + 1`` are lost. The first
       case keeps the held-mark reading, because that reading serves a single fault (a row cut to one
       byte) and the other serves a double fault. It still shifts every later row by one. Section Framing
       names these marks (a held mark one or two bytes after ``A``, the next mark 183 or 184 bytes after
       ``A``) next to the caveat on runs of short rows, and the case stays listed.
     - ``top_false_mark_before_inserted_byte`` (second case), ``top_repeated_mark_with_inserted_byte``
       (first case, listed as a known failure), ``ingest``, ``framing_sweep``
   * - C3
     - Row 4 is cut to 150 bytes, so row 5 opens at beat 878, 150 bytes after ``P`` (beat 728) with
       ``e(A - P) = 32``. A false mark at beat 938, 60 bytes into row 5, lies 210 bytes after ``P``.
       Because ``e(210) = 28`` is below 32 and ``round(210 / 182) = 1``, it re-anchors row 5. The true
       start of row 6 at beat 1060 is then only 122 bytes after the anchor, so it is ignored. It does not
       re-anchor (``e(332) = 32``), so it is held, and at beat 1242 it takes row 6. Row 6 receives no
       bytes, because the bytes after a held mark stay in the current row, and it is lost although it
       arrived intact. Had the false mark been held instead, beat 1060 would have opened row 6 and only
       rows 4 and 5 would be lost. Every row cut to ``n`` bytes (137 to 158) followed by a false mark 46
       to ``363 - 2n`` bytes into the next row loses the third row in this way.
     - medium
     - A mark re-anchors only when it lies within two bytes of the grid of ``P`` (``e(M - P) <= 2``) as
       well as nearer it than ``A``. A third row is then lost only for ``n = 137`` with a false mark 46 or
       47 bytes in and for ``n = 138`` with one 46 bytes in.
     - ``ingest`` (row 4 cut to 150 bytes, false mark 60 bytes into row 5), ``framing_sweep``,
       ``top_cut_row_then_false_mark``
   * - C4
     - A block of exactly 208 rows has a row-start mark on its ``tlast`` beat, which is the next block's
       row 0 mark seen one byte early. The mark lies 181 bytes after the start of row 207, so it is
       accepted and opens row 208. The ``tlast`` byte is discarded, row 207 is lost with 181 bytes, and
       the block is flagged over-length and counted in ``COUNT_OVER_LENGTH`` although it has exactly
       ``ROWS * COLS`` beats. A false mark 137 to 181 bytes into row 207 does the same. At most row 207
       should be lost, and the block should not be flagged.
     - medium
     - A mark on the ``tlast`` beat is now disregarded in every block, because the row it would open can
       receive no byte, so a block of exactly ``ROWS * COLS`` beats keeps row 207 intact. A block is
       flagged over-length when it has more than ``ROWS * COLS`` beats, and only then. A false mark 137
       to 181 bytes into row 207 still opens a row past the last row, so row 207 is lost, but the block
       is not flagged. ``rows_received`` is ``min(rA + 1, ROWS)`` and reads ``ROWS`` after such a mark.
     - ``top_mark_on_last_beat``, ``top_false_mark_in_last_row``, ``top_one_beat_over_length``,
       ``top_mark_past_last_row``, ``ingest``, ``framing_sweep``
   * - C5
     - A commit gives stream ``s`` a new ring, so a change is pending. The next block of ``s`` is dropped
       for want of a buffer while twelve drop records wait, so its drop record is refused and it gets no
       record. Section Ring change lets only a block that gets a record carry and capture the change, so
       the change should stay uncaptured and a later commit could replace it. The design description
       (Registers, timebase and statistics) lets the refused block capture the change, so every later
       ring commit for ``s`` is refused until another block of ``s`` reaches the output. If ``s`` sends
       no further block, ring commits for ``s`` are refused until reset, against the statement that a
       stream without traffic can always be given a new ring. ``RING_PENDING`` reads one in both
       outcomes, so software cannot tell them apart.
     - high
     - Only a block that gets a record captures the change. The output queue settles the room for a drop
       record in the cycle of the block's first beat and reports it to the ingest, which raises the
       capture only for an admitted block or a drop record that will be queued. A refused drop record
       leaves the change uncaptured, ``RING_PENDING`` stays one, and a later commit can replace the
       change.
     - ``top_ring_change_after_refused_drop``, ``regs`` (a refused drop record followed by an accepted
       second commit, and a one-beat block at the commit instant with and without a record),
       ``dma_dvd_128`` and ``dma_small_64`` (the room reported before each drop record against the
       planned refusals, and a refused drop record that carries a change and is never reached),
       ``ingest`` (a block dropped for want of a bank while the queue has no room captures nothing)
   * - C6
     - Blocks arrive back to back, each first beat in the cycle after the previous ``tlast``, which
       section Data stream allows. A commit takes effect only at the end of a cycle in which no block is
       open. The design description lets a commit apply in the cycle after a one-beat block's ``tlast``,
       so the ``tlast`` cycle counts as open. With no idle cycle between blocks, no cycle is ever free of
       an open block, and ``COMMIT`` reads one for as long as the traffic runs. Software then cannot
       enable the decoder, change a ring or end a pending change. The specification does not say whether
       the ``tlast`` cycle is open, so the outcome is left open for verification.
     - high
     - A commit takes effect at the end of the first cycle, from its access phase on, that is free of an
       open block or is the ``tlast`` cycle of the open block. Every unit already took its settings from
       the block's own copy, so a block in flight is never changed. The ingest's ring capture moved to the
       first beat, because a one-beat block can now end at the commit instant.
     - ``top_commit_back_to_back``, ``top_commit_in_last_beat``, ``top_commit_one_beat_block``, ``regs``
       (commits in mid-block under back-to-back blocks, in the ``tlast`` cycle, before and in a one-beat
       block, after a shadow write in the cycle before the ``tlast`` and with a merged second request,
       each against the testbench's own reference of the commit instant)
   * - C7
     - The design description gives as the reason why the row FIFO cannot collide that a byte leaves it
       less than ``D0`` cycles after it arrives. With ``tvalid`` low for 1,000 cycles in mid-row, the
       first byte of that row waits for the row's end and its pass-1 result, far longer than ``D0``
       cycles. No collision follows, because no byte arrives during the pause, but the stated reason does
       not hold.
     - low
     - The design description states the bound in bytes.
     - ``a_bytes_no_collision``

Review of the buffer SECDED plan
--------------------------------

Before the memory protection of the block buffers was built, its plan was reviewed in the same way. The
reviewer had the requirements, the plan and the interface specification's record, latency, counter and
raw-mode sections, and worked cases through the plan. All five findings were taken into the plan before
the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - E1
     - A register after the word check on the corrector's read path gives the corrected word one slot
       after the pair's first write slot. Read, read, idle, write, write costs 40 cycles per column
       codeword and a four-pass ``L`` of about 20,690, over 20,000. Letting the writes trail into the next
       pair's slots instead fails at row boundaries: row 1 reads word 11 before row 0's write of byte 181
       lands, and writes the stale byte back.
     - high
     - No stage is added to the corrector. The check, the correction, the fix XOR and the new check bits
       sit in the cycle between the pool's read register and the write. The check bits of the fix mask
       are prepared in the earlier stages, because the code is linear. Only the drain adds a register.
     - ``corrector`` (every write two cycles after its read, a flipped word shared by the last fix of one
       row and the first of the next, unchanged latency), ``top_latency``, ``top_p16_axi256`` and
       ``top_small`` (``L`` against the formula), ``top_memory_injection_corrected`` (a flipped word at a
       row boundary)
   * - E2
     - Bits 3 and 70 of word 11 flip bytes of rows 0 and 1, both accepted in pass 1. The buffer no longer
       matches the stored syndromes at the hand-off, and row 1 is delivered with a wrong byte while it is
       reported correct.
     - medium
     - The ``memory_error`` flag reports such a block. The testbench checks its delivered bytes against
       the model, and leaves the two syndrome invariants off for every block whose buffer holds an
       uncorrectable data flip, read or not, as the test plan states.
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw`` (double flips in data bits and in
       check bits at 1, 4 and 6 passes), ``top_memory_double_flip_in_unread_parity_word``,
       ``top_memory_upsets_back_to_back``, ``model``
   * - E3
     - One flip in a word that a pass-2 and a pass-3 fix both touch counts once in corrected mode, where it
       is scrubbed, and three times in raw mode. A double flip in a parity-row word sets ``memory_error``
       only in raw mode, where the drain reads the parity rows.
     - low
     - The specification exempts the two counts and the flag from the rule that raw mode reports the same
       counts, and states which reads each mode makes.
     - ``top_memory_injection_corrected`` and ``top_memory_injection_raw`` (the same flips in both modes,
       counts against the model), ``dma_dvd_128``, ``model``
   * - E4
     - Rows 201 to 207 are missing and the injection names a word of row 205. The ingest never writes the
       word, so nothing is flipped, while later passes read it as an erasure.
     - low
     - The flip applies only when the ingest writes the word, and the model follows the same rule.
     - ``ingest`` (a word of missing row 205 and of skipped row 207), ``top_memory_injection_corrected``
       and ``top_memory_injection_raw`` (a word of a missing row and of a row skipped by framing),
       ``model``
   * - E5
     - With six passes, raw mode, 64-bit AXI and a stalled write channel, block k still drains when block
       k + 1's pass 2 starts, and a corrector read and a drain read find a flip in the same cycle. A
       counter per read event would lose one, and a sum taken from the records misses blocks discarded
       for a full ring.
     - low
     - The output adds each block's two counts into the 32-bit saturating counters when it is done with
       the block, after its record or at its discard, so one source updates the counters.
     - ``top_memory_upsets_back_to_back`` (40 blocks back to back over eight streams with flips, write
       stalls, slow responses and a full ring, counters against the model), ``dma_dvd_128`` (one memory
       event per finished block, a discard with the corrector's counts only), ``regs`` (an add meeting a
       counter read and a cause clear)

Review of the second decode engine plan
---------------------------------------

The plan of the second decode engine was reviewed in the same way before its RTL was written. The reviewer
had the requirements, the plan and the interface specification's admission, latency, output, statistics,
register and meeting-request sections. The ``L`` figures for seven to twelve passes, the bank and buffer
counts at back-to-back arrival, the bound on the pass-1 rows of two later blocks and the widths of the
counts were recomputed and hold. All three findings were taken into the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - G1
     - Twelve passes with engine 1 idle. Full block A ends at 0 on engine 0 and completes at 63,834.
       Block B, cut to 1,000 beats, ends at 1,064 and takes engine 1 until 64,898. Full block C ends at
       38,984 with both engines busy and is dropped for ``ENGINE_BUSY``, and it holds the third bank to
       39,285, so full block D starts at 39,049 with no bank and is dropped for ``NO_BANK``.
     - medium
     - A block takes an engine only if the engine it leaves completes its last block by
       ``T + ROWS * COLS + 1``, the earliest ``tlast`` of a full block behind it. B is then dropped, and C
       and D are kept.
     - ``top_truncated_block_leaves_engine_for_full_blocks`` (the sequence at twelve and eight passes,
       and at six passes, where B is kept), ``ingest_engine_cases`` (the same sequence at 12, 8 and 6
       passes, three banks held with both engines busy, and engines that complete at ``T``, ``T + 1`` and
       ``T + 2``), ``ingest_one_engine_engine_cases``, ``top_block_takes_other_engine_completing_at_tlast``,
       ``top_engine_busy_with_both_engines_busy``, the ``scheduler`` and ``scheduler_engine1`` proofs (both
       release outputs against decode-complete at one to twelve passes), ``model``
   * - G2
     - A ends at 0 at twelve passes and completes at 63,834. After a commit of four passes, B ends at
       46,064 and completes at 63,834 too. C, cut short, ends at 63,533 with both engines busy and is
       dropped for ``ENGINE_BUSY``, so its buffer becomes ready at ``T + D0`` = 63,834. A queue that takes
       two ready marks per cycle loses C's, the output waits on C for good and every later block is
       dropped.
     - medium
     - The output queue takes three ready marks in one cycle, one from each engine's decode-complete and
       one from a block dropped for ``ENGINE_BUSY`` at ``T + D0``, and three banks can be freed in one
       cycle. The specification lists the case among its meeting requests.
     - ``top_three_blocks_ready_in_one_cycle`` (the sequence above, with the marks of both engines and
       the drop in one cycle), ``top_later_block_completes_first_waits_in_order``, ``dma_dvd_128``,
       ``dma_dvd_256`` and ``dma_small_64`` (ready marks out of arrival order and three in one cycle),
       the ``queue`` and ``pool`` proofs with both engines, ``model``
   * - G3
     - The pass count field CTRL.PASSES holds bits 6 to 4. Software writes 12, the field keeps 4, the
       commit is accepted and the block runs four passes while LATENCY reads 17,770.
     - low
     - The field is bits 7 to 4 in CTRL and ACTIVE_CTRL and as wide in every struct and record field that
       carries it. A commit refuses 0 and every count above 12, or above 6 with one engine.
     - ``top_commit_refuses_pass_counts_out_of_range`` in the default build, in ``top_p4_streams1`` and in
       the one-engine ``top_axi64`` (every value from 0 to 15, with LATENCY and the record's pass count), ``regs`` and
       ``regs_one_engine`` (every pass count committed, LATENCY against its formula),
       ``top_latency_every_pass_count``, ``model``
   * - W1
     - F = 16 and 17 failed rows (rows 10 to 26, eight errors each, in different columns). A weighted
       column pass that erases rows 10 to 25 has ``f = 2t`` and accepts every column, so the eight columns
       that hold row 26's errors are forced to wrong words. An errors-only pass would have corrected the
       block. A row with 11 flags and k = 10 is forced in the same way.
     - high
     - ``WEIGHTED`` erases all ``n`` suspects only while ``n`` is at most the limit, and otherwise at most
       ``min(limit, parity - 2)`` of them, so two parity symbols stay free whenever a suspect is left out.
       ``FAILED`` keeps the rule of the requirements and stays the reset policy of the column passes.
     - ``top_weighted_column_limit_leaves_parity`` (17 failed rows at F = 16 and 15),
       ``top_weighted_row_limit_leaves_parity`` (11 flags at k = 10 and 9), ``scheduler_p8`` and
       ``scheduler_engine1`` (cut column and row passes on both engines), ``ingest`` (pass-1 cuts),
       ``model``, ``codec`` (the chosen erasures against reedsolo)
   * - W2
     - The row score was the row's candidate count under the cutoff. At cutoff 0 every row that failed
       through unflagged errors scores 0, and at cutoff 8 every intact row scores 182, so failed rows tie
       and the lowest row numbers win whatever their confidence.
     - low
     - The score is the sum of ``8 - rank`` over the row's stored bytes, independent of the cutoff, with
       lost and missing rows above every intact row.
     - ``top_weighted_column_pass_takes_highest_scores`` (the rows chosen differ from the lowest-numbered
       ones), ``ingest`` (scores and ranked lists against the reference), ``scheduler_p8``, ``model``
   * - W3
     - The plan allowed a stage for the row list's last insertion. Such a stage exists at every setting,
       so it would move ``L``, LATENCY and every decode-complete at cutoff 0, and the pass-1 job would
       leave a cycle later.
     - low
     - The insertion is one compare and a shift per entry in the byte's own cycle, and a row that ends at
       ``tlast`` reads the list's next state. ``D``, ``D0`` and ``L`` do not change.
     - ``top_latency``, ``top_latency_every_pass_count`` and every other top-level test, which now drive a
       reliability on every beat, ``ranked_list_row`` (next-state outputs before the edge), ``ingest``
   * - W4
     - A commit between back-to-back blocks takes effect at the next first beat, and software cannot tell
       from the records which block was the first decoded with the new cutoff and limits.
     - low
     - The record carries the block's captured policy word and CONFIDENCE value in bytes 116 to 123.
     - ``top_weighted_commit_back_to_back_records`` (every record's settings against the model), ``dma_dvd_128``
       (settings of decoded and dropped records), ``regs``
   * - W5
     - Found in the reference model after W1 was taken in, by decoding the same channel blocks with
       flags-only and weighted settings. A column pass that erases 14 of more than 16 failed rows keeps two
       parity symbols free, and they correct one error, so a column with two errors in the rows left out
       decodes to a wrong word with probability near 0.8. At 1,500 byte errors a block, ``WEIGHTED`` in
       every pass at cutoff 2 miscorrected 11 of 12 blocks without marking them, where flags alone
       delivered every block clean.
     - high
     - A word whose erasure list was cut is accepted only if ``2e + f`` is at most the parity count less
       two, so the two free symbols detect and never correct. The job carries a ``cut`` bit from the
       pass-1 job builder and the scheduler to the Chien and Forney stage.
     - ``weighted-comparison`` (the comparison before and after), ``top_weighted_mixed_policies_twelve_passes``,
       ``top_weighted_corner_cases`` and ``top_small_weighted_small_geometry`` (delivered-bytes check),
       ``engine_p8``, ``model``, ``codec``
