Dandenong-ECC test plan
=======================

The decoder is verified mainly at the top level. The top-level testbench drives the data and header
streams, answers the AXI write master from a memory model and programs the registers over APB. Every
block it sends is also given to the C reference model, which frames, decodes and pairs the block as the
interface specification describes, and every record and data area that lands in memory is compared with
the model byte for byte. Counters, producer indices and statistics are compared with the model where a
test reads them. The unit testbenches under ``dv/`` check each unit against a reference of its own.

A corner case counts as tested only if the test shows that its stimulus produced the case. Where the
case is a property of the decode (an erasure count, an error count or a pass outcome), the test asks the
model for its trace of the block and fails if the trace does not show the case. The trace gives, for
every pass and codeword, the erasures ``f``, the errors ``e`` of an accepted word, the register length
``L_r`` and the outcome, together with each pass's failures, the length of its erasure list and the lost
rows that entered it. Where the case is visible inside the design, a cover point at the end of
``dv/top/tb_top.sv`` shows that it happened.

Running the tests
-----------------

You build the top-level testbench once and run a test named ``top_NAME`` below with::

    make JOBS=2 build-top
    make run-top_NAME

You run a build variant (``top_p4`` and the others) with ``make JOBS=2 test-top_p4``. Every top-level
test prints its progress and the model's view of each case, in lines that start with ``[case]``, and
ends with a line of the form ``N passed, N failed``. ``make coverage`` reports every cover point as hit
or missed. The corner tests place their errors by row and column of the default geometry, so you should
not run them in the small-geometry build.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Shown by
   * - A row with exactly ten flagged erasures under FLAGS in pass 1, and under FLAGS in pass 3 after
       errors-only passes 1 and 2. A row with ten flags of which only six are wrong is corrected with
       four fixes of value zero.
     - ``top_row_10_erasures``
     - trace (``f = 10``, accepted), ``c_row_full_erasures``
   * - A row with eleven flags decodes errors only, in pass 1 and in pass 3. The eleventh flag carries
       an error, so a decoder that used the first ten flags would fail the row.
     - ``top_row_11_erasures``
     - trace (``f = 0``, five errors corrected)
   * - A column in pass 2 with ten failed rows as erasures and three errors, ``2e + f = 16``, is
       corrected. The three errors come from row codewords that pass 1 cannot see.
     - ``top_col_2e_f_16``
     - trace (``f = 10``, ``e = 3``, accepted)
   * - The same column with eleven failed rows, ``2e + f = 17``, is not accepted and pass 3 corrects
       it with the failed column as an erasure.
     - ``top_col_2e_f_17``
     - trace (``f = 11``, failed)
   * - A lost row is kept through pass 2, which ends with eleven failed columns, fails pass 3 without a
       decode, and is cleared by pass 4. Twenty rows with seven errors are corrected only in pass 3.
       At three passes the lost row is reported failed.
     - ``top_lost_row_third_pass``
     - trace, ``c_lost_row_later_pass``, ``c_lost_row_cleared``
   * - Errors in parity bytes: parity columns, parity rows and both, and parity errors whose only
       nonzero syndrome is the first, which give the locator 1 with register length 1.
     - ``top_parity_errors``, ``top_parity_rows_and_columns``
     - trace (``L_r = 1``, degree 0, failed)
   * - A candidate whose root lies in the shortened part of the row code, at the first and the last
       shortened position, and a two-root candidate with one valid root.
     - ``top_shortened_root``
     - trace (roots counted over the valid and the unshortened positions)
   * - Seventeen failed rows force an errors-only column pass.
     - ``top_17_failed_rows`` (the block of ``top_bitmaps_of_delivered_block``, with its trace checked)
     - trace (17 failures, erasure list of pass 2 empty)
   * - Reset in mid-block while the next block's header has already been accepted and another is
       presented through the reset.
     - ``top_reset_mid_block`` (the sequence of ``top_reset``, with the reset edges checked), ``top_reset_busy``
     - test checks at the reset edges
   * - A block for a stream without a ring is dropped without a record, as is a tag past the stream
       count, and the stream's next block is decoded once it has a ring.
     - ``top_stream_without_ring``
     - ``c_drop_stream_without_ring``, ``c_drop_bad_stream``
   * - Parameter ends: four and sixteen Chien lanes, one stream, 64 and 256-bit AXI, and the small
       geometry.
     - ``top_p4``, ``top_p16``, ``top_streams1``, ``top_axi64``, ``top_axi256``, ``top_small``
     - the variant's own tests
   * - Long back-to-back runs at four and at six passes.
     - ``top_long_b2b4``, ``top_long_b2b6``
     - records compared with the model

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Invariant
     - Tests
     - Shown by
   * - 1. A word reported correct has zero syndromes.
     - the invariant checker, in every top-level test
     - the checker's count of words checked
   * - 2. The updated syndromes equal syndromes recomputed from the buffer at every pass boundary.
     - the invariant checker, in every top-level test
     - the checker's count of barriers
   * - 3. ``2e + f`` never exceeds the parity count.
     - the engine's assertion in every test, ``top_col_2e_f_16`` at the bound
     - trace (``2e + f = 16``)

Review cases
------------

The cases are those of the design review findings. ``scheduler_sweep``, ``corrector`` and the other
unit tests named in that table are not repeated here.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Review case
     - Tests
     - Shown by
   * - R1, header pairing after enable, late, extra and lost ``tlast``
     - ``top_header_pairing``, ``top_enable_mid_traffic``
     - ``c_discard_disabled``, ``c_stale_header``, ``c_record_multi_header``
   * - R2, syndrome banks change hands at short gaps
     - ``top_syndrome_bank_handover``
     - records compared with the model
   * - R3, a truncated block dropped for ``ENGINE_BUSY``
     - ``top_engine_busy_truncated_block``
     - ``c_drop_engine_busy``
   * - R4, four Chien lanes
     - ``top_p4``
     - exact ``L`` in every record
   * - R5, bitmaps of the delivered block
     - ``top_bitmaps_of_delivered_block``, ``top_17_failed_rows``
     - trace
   * - R6, next-block rows against the later passes
     - ``top_start_phase_sweep``
     - exact ``L`` in every record
   * - R7, a lost row's write meets a pass-1 result
     - ``top_lost_row_meets_row_result``
     - ``c_record_lost_rows``
   * - R8, two fixes in one buffer word
     - ``top_fixes_sharing_buffer_word``
     - records compared with the model
   * - L1, missing rows after a truncated block
     - ``top_truncated_block``
     - ``c_record_lost_rows``
   * - L2, lost ``tlast`` and the next block's header
     - ``top_lost_tlast_headers``
     - ``c_stale_header``
   * - L3, ring change and raw mode
     - ``top_ring_change``, ``top_raw_boundary``, ``top_commit_refused``
     - ``c_ring_switch``, ``c_record_ring_switch``, ``c_commit_refused``
   * - L4, statistics window after reset
     - ``top_errors``
     - statistics compared with the model
   * - L5, slipped byte and false mark
     - ``top_slipped_bytes_and_marks``
     - ``c_record_lost_rows``
   * - S1, lost header
     - ``top_missing_header``
     - ``c_drop_no_header``
   * - S2, ``tvalid`` pause in mid-row
     - ``top_tvalid_pause``
     - records compared with the model
   * - S3, lost rows full of zeros
     - ``top_zero_lost_rows``, ``top_lost_row_third_pass``
     - ``c_lost_row_cleared``, ``c_row_forced_fail``
   * - S4, parity errors giving the locator 1
     - ``top_parity_rows_and_columns``, ``top_parity_errors``
     - trace (``L_r = 1``, degree 0)
   * - S5, short rows
     - ``top_short_row``
     - ``c_record_lost_rows``
   * - S6, ring change while ``RING_SWITCH`` is set
     - ``top_commit_refused``, ``top_ring_change``
     - ``c_ring_switch``, ``c_commit_refused``
   * - B1, false marks and short rows under the held-mark and re-anchor rules
     - ``top_false_marks_early_in_row``, ``top_false_marks_late_in_row``, ``top_one_short_row``
     - ``c_record_lost_rows``
   * - B2, ring changes that are pending, captured and reached
     - ``top_two_ring_changes_slow_clear``, ``top_two_ring_changes_early_clear``,
       ``top_ring_change_idle_streams``, ``top_ring_change_without_slots``,
       ``top_ring_change_back_before_capture``, ``top_commit_refused``
     - ``c_commit_refused``, ``c_ring_switch``
   * - B3, bytes after a held mark at the tail of a short row
     - ``top_short_row_then_failed_last_row``, also in the sixteen-lane build
     - records compared with the model
   * - B4, a mark on a ``tlast`` beat
     - ``top_tlast_mark_truncated_block``
     - records compared with the model

Commits, ring changes and the end of a block
--------------------------------------------

These tests check the rules for commits at block boundaries, ring changes after a refused drop record
and the framing at the end of a block. In the commit tests the blocks are sent back to back, each first
beat in the cycle after the previous ``tlast``. The testbench plans the cycle of every beat before it
queues the blocks, watches the COMMIT write on the bus and the beats on the data stream, and hands the
shadow copy to the model at the end of the cycle in which the commit must take effect. That cycle is the
first one from the access phase of the COMMIT write that is free of an open block or is a ``tlast``
cycle, but never the cycle directly after the access phase of a shadow write. The test then checks that
the planned cycle and the observed one agree, that COMMIT read one up to that cycle and zero after it,
and that COMMIT_STATUS, ACTIVE_CTRL and ACTIVE_POLICY equal the model's.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Shown by
   * - Ten blocks back to back over three streams. A commit that changes the pass count and one that
       moves a ring, each requested in mid-block, apply from the next block on.
     - ``top_commit_back_to_back``
     - effect cycle equal to the planned ``tlast``, records compared with the model
   * - The same with one-beat blocks at the boundaries. One commit is written in the single cycle of a
       one-beat block. A one-beat block that follows a decoded block is dropped because the engine is
       still busy, and the block after it finds no free syndrome bank.
     - ``top_commit_one_beat_block``
     - effect cycle, ``c_drop_engine_busy``, ``c_drop_no_bank``, records compared with the model
   * - COMMIT written in the ``tlast`` cycle, with the next block in the following cycle.
     - ``top_commit_in_last_beat``
     - effect cycle, records compared with the model
   * - A ring change for an idle stream after its drop record was refused for want of queue room. A
       second change is taken, the next block lands in the second ring, and RING_PENDING reads one
       after that block's first beat and zero once its record has landed.
     - ``top_ring_change_after_refused_drop``
     - ``c_drop_queue_full``, ``c_ring_switch``, RING_STATUS compared with the model
   * - A full block with a row-start mark on its ``tlast`` beat keeps its last row and is not flagged.
     - ``top_mark_on_last_beat``
     - model framing, records and COUNT_OVER_LENGTH compared with the model
   * - A false mark 150 bytes into the last row loses that row only, and the block is not flagged.
     - ``top_false_mark_in_last_row``
     - model framing, records and COUNT_OVER_LENGTH compared with the model
   * - A block of ``ROWS * COLS + 1`` beats is flagged over-length.
     - ``top_one_beat_over_length``
     - ``c_over_length``, COUNT_OVER_LENGTH compared with the model
   * - A mark that jumps past the last row gives ``ROWS`` rows received and no over-length flag.
     - ``top_mark_past_last_row``
     - model framing, records compared with the model
   * - A false mark 181 bytes into a row that holds one inserted byte costs that row and the next only.
     - ``top_false_mark_before_inserted_byte``
     - model framing, block delivered exact
   * - A start mark repeated on the next byte in a row that holds one inserted byte. The framing rules
       keep the held mark for a row cut to one byte, so every later row moves one row late. This test
       is listed as a known failure.
     - ``top_repeated_mark_with_inserted_byte``
     - model framing (fails by the rules)

Cover points
------------

The three cover points below were missed by the regression before the corner tests were added. The
hits were counted by ``scripts/coverage.py`` over the ten corner tests alone, at seed 1, and the full
``make coverage`` has not been run again with them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
     - Tests that hit it
   * - ``c_row_full_erasures``
     - 2
     - ``top_row_10_erasures`` and ``top_row_11_erasures``, one pass-3 row each
   * - ``c_lost_row_later_pass``
     - 2
     - ``top_lost_row_third_pass``, pass 3 of each block
   * - ``c_drop_stream_without_ring``
     - 1
     - ``top_stream_without_ring``

Note that ``c_row_full_erasures`` watches the row jobs of the later passes only. A pass-1 row with ten
erasures does not hit it, so the pass-1 case of ``top_row_10_erasures`` is shown by the model's trace
alone. ``c_drop_stream_without_ring`` takes the stream tag from the newest header accepted before the
drop, which is the dropped block's own header as long as no other header arrives between its first beat
and the drop.
