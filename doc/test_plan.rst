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

You run a build variant (``top_p4_streams1`` and the others) with ``make JOBS=2 test-top_p4_streams1``,
or one of its tests with ``make run-top_p4_streams1_NAME`` once it is built. The variants are listed
below. The ``top_axi64`` variant is the build with one engine, so it runs the decoder of release 1.1 at
the default number of Chien lanes. Every top-level test prints its progress and the model's view of each case, in lines
that start with ``[case]``, and ends with a line of the form ``N passed, N failed``. ``make coverage``
reports every cover point as hit or missed. The corner tests place their errors by row and column of the
default geometry, so you should not run them in the small-geometry build. The exception is
``more_failed_rows_than_column_parity_row_0_clean``, which places its errors by the build's parity counts
and runs in ``top_small`` and ``top_small_row_parity8``. The two tests of failed columns past the column
parity need a build with more row than column parity and run in ``top_small_row_parity8`` only.

The second seeds of the long runs at four, six and twelve passes and of the random single framing faults
(``top_long_b2b4_seed2``, ``top_long_b2b6_seed2``, ``top_long_b2b12_seed2`` and
``top_random_single_framing_faults_seed2``) are release runs. Their first seeds check the same behaviour
in the test command, and ``make release-runs`` runs the second seeds for a release.

Build variants
~~~~~~~~~~~~~~

Each variant is built once with the parameters below and the defaults elsewhere. Where the latency table
of the interface specification (section Latency) gives the build a sustained pass count, the variant runs
12 blocks back to back at that count. Every variant checks ``L`` at every pass count that the build takes,
1 to 12 with two engines and 1 to 6 with one.

.. list-table::
   :header-rows: 1
   :widths: 18 30 12 40

   * - Variant
     - Parameters
     - Sustained passes
     - Tests
   * - ``top_p4_streams1``
     - ``CHIEN_LANES`` = 4, ``STREAMS`` = 1
     - 6
     - ``smoke``, ``throughput_three_passes``, ``throughput``, ``sustained``, ``latency``,
       ``register_access_refused``, ``memory_flip_smoke``, ``commit_refuses_pass_counts_out_of_range``,
       ``latency_every_pass_count``, ``engine_busy_truncated_block``, ``engine_busy_at_tlast_boundary``
   * - ``top_p16_axi256``
     - ``CHIEN_LANES`` = 16, ``AXI_DATA_WIDTH`` = 256
     - 12
     - ``smoke``, ``errors``, ``latency``, ``sustained``, ``short_row_then_failed_last_row``,
       ``throughput``, ``memory_flip_smoke``, ``latency_every_pass_count``
   * - ``top_axi64``
     - ``AXI_DATA_WIDTH`` = 64, ``ENGINES`` = 1
     - 6
     - ``smoke``, ``throughput``, ``errors``, ``memory_flip_smoke``, ``sustained``, ``latency``,
       ``latency_every_pass_count``, ``commit_refuses_pass_counts_out_of_range``,
       ``engine_busy_truncated_block``, ``engine_busy_at_tlast_boundary``
   * - ``top_small``
     - the small geometry
     - 4
     - ``smoke``, ``errors``, ``latency``, ``sustained``, ``memory_flip_smoke``,
       ``latency_every_pass_count``, ``weighted_small_geometry``,
       ``more_failed_rows_than_column_parity_row_0_clean``
   * - ``top_small_row_parity8``
     - the small geometry with ``ROW_PARITY`` = 8 and ``COL_PARITY`` = 4
     - none given
     - ``smoke``, ``errors``, ``latency``, ``memory_flip_smoke``,
       ``latency_every_pass_count``, ``weighted_small_geometry``,
       ``more_failed_rows_than_column_parity_row_0_clean``,
       ``failed_row_pass_erases_six_columns_past_column_parity``,
       ``failed_row_pass_erases_up_to_row_parity_columns``

The ``sustained`` test is given the table's count and fails unless the rule of section Latency, applied
to the model's ``L``, gives the same count. It then expects a record for every block and no drop. The
default build runs it as ``top_sustained`` at twelve passes.

The latency table gives ``top_small_row_parity8`` no sustained count, so that variant runs no
``sustained`` test. The rule of section Latency for engines and banks would allow four passes (``L`` is 957
cycles at four passes and 1,397 at five, against 1,025), but the specification promises no drop for
``NO_BUFFER`` only in the default build, and at four passes with the write channel stalled half the time a
block of this build is dropped for want of a buffer, as the model predicts.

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
   * - More failed rows than column parity with row 0 clean, at the small geometry, three passes and
       the reset POLICY and CONFIDENCE. Rows 1 to 7 each carry three errors, one more than the row code
       corrects, so pass 1 fails seven rows, one more than its failed-row list keeps, and decodes row 0
       clean. The errors fall in different columns, which pass 2 corrects errors only, or share three
       columns, which pass 2 fails and pass 3 erases. Blocks cut after one and after two rows as encoded
       fail pass 1 with 23 and 22 missing rows, whose lost marks are kept to the end of the block. Each
       block is decoded on both engines and must reach its record with no assertion firing. With
       ``ROW_PARITY`` = 8 and ``COL_PARITY`` = 4, rows 1 to 5 carry five errors each, and the shared
       columns are five, which pass 3 takes as erasures although they are more than the column parity.
     - ``top_small_more_failed_rows_than_column_parity_row_0_clean``,
       ``top_small_row_parity8_more_failed_rows_than_column_parity_row_0_clean``
     - trace (7 or 5 failures with row 0 accepted and pass 2 errors only; 23 and 22 lost rows), full-length
       blocks delivered exact
   * - A ``FAILED`` row pass after a column pass that fails more columns than ``COL_PARITY`` and at most
       ``ROW_PARITY``, in a build of 24 rows and 20 columns with ``ROW_PARITY`` 8 and ``COL_PARITY`` 4, at
       four passes and the reset POLICY and CONFIDENCE. Rows 0, 1, 2, 7 and 19 each carry errors in
       columns 5, 7, 8, 15, 16 and 18, so pass 1 fails the five rows, pass 2 runs errors only and fails the
       six columns, and pass 3 gives every row the six columns as erasures and restores the block. Eight
       seeded random blocks of the same build fail 5 to 8 columns in pass 2, and half of them also carry
       an error outside those columns in one failed row.
     - ``model``
     - trace (5, 6, 0 and 0 failures, six erasures in every row of pass 3), a record with no failed row or
       column, 30 symbols corrected and 144 erasures used, and the block delivered exact. The random blocks
       are compared with the test's own decoder given the erasures of the reset policies.
   * - More failed columns than column parity before a ``FAILED`` row pass, in a build with
       ``ROW_PARITY`` = 8 and ``COL_PARITY`` = 4, at four passes and the reset POLICY and CONFIDENCE.
       Rows 0, 1, 2, 7 and 19 each carry a wrong byte in columns 5, 7, 8, 15, 16 and 18 of a block sent
       whole, with no flags. Pass 1 fails the five rows, pass 2 decodes errors only and fails the six
       columns, and pass 3 gives every row the six columns as erasures and restores the block. The block is
       decoded once on each engine.
     - ``top_small_row_parity8_failed_row_pass_erases_six_columns_past_column_parity``
     - trace (5, 6, 0 and 0 failures, pass 3 erasing columns 5, 7, 8, 15, 16 and 18 in every row),
       record with no failed row or column, no uncorrectable count, 5 rows failing pass 1, 30 symbols
       corrected and 144 erasures used, block delivered exact
   * - The same case in blocks drawn from the seed, with 5 to 8 failed columns and 5 to 10 failed rows. At
       four passes a grid of failed rows and columns fails pass 1 and pass 2, and pass 3 restores it. At
       six passes three helper rows also fail pass 1 and make pass 2 fail nine columns, so pass 3 decodes
       errors only and the grid reaches the case in passes 4 and 5.
     - ``top_small_row_parity8_failed_row_pass_erases_up_to_row_parity_columns``
     - trace (failures and erasure list of every pass), record with no failed row or column, rows failing
       pass 1, symbols corrected and ``24 m`` erasures used for ``m`` failed columns, blocks delivered
       exact on both engines
   * - More failed columns than column parity before a ``FAILED`` row pass, in a build of 24 by 20
       bytes with ``ROW_PARITY`` 8, ``COL_PARITY`` 4 and four Chien lanes, at the reset POLICY and
       CONFIDENCE. Five to eight rows are each wrong in the same five to eight columns, so pass 1 fails
       the rows, pass 2 runs errors only and fails the columns, and pass 3 gives every row those columns
       as erasures. The first block has rows 0, 1, 2, 7 and 19 wrong in columns 5, 7, 8, 15, 16 and 18
       at four passes. The eight blocks run three to twelve passes, two of them in raw mode, and the
       erasures of every later-pass job, the record, the buffer and the stored syndromes are compared
       with the scheduler reference.
     - ``scheduler_more_failed_columns_than_column_parity``
     - reference (pass 2 fails 5 to 8 columns), at least 24 row jobs with more than 4 erasures
   * - Reset in mid-block while the next block's header has already been accepted and another is
       presented through the reset.
     - ``top_reset_mid_block`` (the sequence of ``top_reset``, with the reset edges checked), ``top_reset_busy``
     - test checks at the reset edges
   * - A block for a stream without a ring is dropped without a record, as is a tag past the stream
       count, and the stream's next block is decoded once it has a ring.
     - ``top_stream_without_ring``
     - ``c_drop_stream_without_ring``, ``c_drop_bad_stream``
   * - Parameter ends: four and sixteen Chien lanes, one stream, 64 and 256-bit AXI, the small
       geometry, more row than column parity, and one and two engines. Sixteen lanes sustain twelve
       passes and four lanes six with two engines, the one-engine build sustains six at eight lanes, and
       the small geometry four.
     - ``top_p4_streams1`` (four lanes, one stream), ``top_p16_axi256`` (sixteen lanes, 256-bit AXI),
       ``top_axi64`` (64-bit AXI, one engine), ``top_small``, each with ``sustained`` and
       ``latency_every_pass_count``, and ``top_small_row_parity8`` (more row than column parity) with
       ``latency_every_pass_count``
     - the variant's own tests
   * - Long back-to-back runs at four, six, eight and twelve passes.
     - ``top_long_b2b4``, ``top_long_b2b6``, ``top_long_b2b8``, ``top_long_b2b12``
     - records compared with the model
   * - Raw blocks at two and at four passes with one framing fault each (an inserted byte, a dropped byte,
       a false mark, a cut row and a missing mark) whose lost rows a column pass clears. One more block
       has the start mark of row 199 repeated on its next byte and one byte inserted in the row, so rows
       from 200 on are stored one row late and the column passes correct them in corrected mode.
     - ``top_raw_block_with_lost_rows``
     - model framing and correction, rows 201 to 207 holding the rows sent before them, bytes that differ
       in the delivered-bytes check

Delivered bytes
---------------

The top-level scoreboard checks section Delivered bytes of the interface specification on every record
that lands in memory, as a check of its own beside the comparison with the model. The testbench keeps
every block from the moment it is made: the clean encoded block, and the stream as sent, in which each
byte carries its position in the block, or none for an inserted byte. The framing-fault helpers (insert,
delete, mark, truncate, join and extend) keep these positions up to date, and the bytes of the second
block of a join belong to no position of the first.

For a decoded block the check reads the data area back from the memory model and the two bitmaps from
the record as written. A byte fails the check if it differs from the byte sent at its position and lies
in neither a failed row nor a failed column. For a raw block the byte received at the position is used
instead, that is the byte sent there with its error, and a position that no byte reached always counts
as differing. A drop record must come without data bursts. The model's prediction takes no part, except
that the model's queue names the block that a record belongs to.

The rule is stated only for blocks without the ``memory_error`` flag. A decoded block whose record
carries the flag is compared byte for byte with the model's prediction instead, which holds the data
flips that its uncorrectable reads leave. A run with such blocks adds a line of the form ``[delivered] N
blocks with memory_error checked against the model's prediction, M failed``.

Verbose runs print one line per block that starts with ``[delivered]``. Every top-level run ends with a
summary line of the form ``[delivered] N blocks checked, M bytes differ, all in failed rows or columns``,
or with one that gives the number of blocks that FAILED, and each failing block adds a line naming its
row and column and one listing its faults. Each block counts as one check in the final ``N passed, N
failed``. ``framing_sweep_stray`` and ``model_framing_gaps`` apply the same check to the model's own
decode of every case, in corrected and in raw mode at four passes, and print the same summary, as does
``model`` for its blocks with lost rows. The test runner counts a listed known failure as a real failure
unless its log holds that summary with at least one block and no failure.

Two kinds of block pass the check only because of the rules of sections Lost rows and Bitmaps and counts
of the interface specification. After 91 to 181 stray bytes ahead of the row 0 mark, framing stores every
row one row late. A column then holds the sent column moved down by one row, and because the column code
is cyclic, that is a column codeword whenever the byte moved out of row 207 is zero. A few columns pass
in this way, but nearly all others fail, so row 0 keeps its lost mark through every column pass and the
record marks every column failed.

A block that ends within its first eight rows has more than 16 missing rows. An errors-only column pass
takes each of its columns, which holds at most eight nonzero bytes, to the zero codeword, so every column
passes and the data area holds zeros. The lost marks are kept to the end of the block, however, and the
record marks every missing row and every column failed.

The model self-test adds more blocks with lost rows: a one-beat block, blocks of 8, 16 and 17 received
rows and blocks with 16 and 17 rows lost inside them, each at two to four passes, and two blocks that end
their last pass with a lost row. Each is decoded in corrected and in raw mode. The runs below give the
results of the check.

.. list-table::
   :header-rows: 1

   * - Run
     - Blocks checked
     - Blocks failed
   * - ``make test-framing_sweep_stray`` (seed 1)
     - 362
     - 0
   * - ``make test-model_framing_gaps``
     - 186
     - 0
   * - ``make test-model``
     - 40
     - 0
   * - ``make run-top_stray_bytes_before_row_0`` (seed 1)
     - 6
     - 0
   * - ``make run-top_commit_one_beat_block`` (seed 1)
     - 8
     - 0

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
   * - 4. Every buffer word holds the check bits of its data, unless the test flipped a bit of it.
     - the invariant checker, in every top-level test
     - the checker's count of buffer words decoded

The invariant checker decodes every buffer word with a Hsiao decoder of its own, built from the columns
given in section Memory protection of the interface specification, before it computes any syndrome. A
word with one flipped bit is corrected, and an uncorrectable word is used as read. A word whose syndrome
is not zero must be one that the test flipped, through INJECT or by an upset, so a wrong check bit
written by the ingest, the clear or the corrector fails the check.

Invariants 1 and 2 are turned off for a block that the model marks, that is a block whose buffer holds,
after the ingest's writes and before the decode starts, a word with two flipped bits of which at least one
is a data bit. The stored syndromes come from the bytes as received, and such a word holds wrong data
that no decode sees, so the buffer can no longer match them, whether or not a read meets the word. For a marked
block the checker still compares each nonzero flag with the stored syndromes and checks that no row with
a lost mark is accepted. Every run prints the number of blocks and pass boundaries checked this way.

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
     - ``top_engine_busy_truncated_block`` in ``top_axi64``,
       ``top_engine_busy_with_both_engines_busy``
     - ``c_drop_engine_busy``, ``c_engine_busy_both_busy``
   * - R4, four Chien lanes
     - ``top_p4_streams1``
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
   * - E1, fixes at a row boundary that share a word with a flipped bit, and ``L`` unchanged
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``, ``top_memory_upsets_back_to_back``
     - exact ``L`` in every record, ``c_memory_single_read``
   * - E2, double flips in data bits and in check bits
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``, ``top_memory_upsets_back_to_back``
     - ``c_memory_double_read``, ``c_memory_poisoned_read``, the checker's count of blocks with the
       invariants off
   * - E3, raw mode counts memory errors differently
     - ``top_memory_injection_raw``, ``top_memory_upsets_back_to_back``
     - ``c_memory_raw_read``, records compared with the model
   * - E4, injection into a word the ingest never writes
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``
     - counts of zero, worked from the specification
   * - E5, both sources of the memory counters in one run with a full ring
     - ``top_memory_upsets_back_to_back``
     - COUNT_MEMORY_CORRECTED and COUNT_MEMORY_UNCORRECTABLE compared with the model
   * - G1, a truncated block takes the idle engine and two full blocks are lost
     - ``top_truncated_block_leaves_engine_for_full_blocks``
     - ``c_engine_reserve_drop``
   * - G2, three buffers become ready in one cycle
     - ``top_three_blocks_ready_in_one_cycle``
     - ``c_three_ready_one_cycle``, ``c_engines_complete_together``
   * - G3, the pass count field holds only 0 to 7
     - ``top_commit_refuses_pass_counts_out_of_range``, also in ``top_p4_streams1`` and ``top_axi64``
     - ``c_commit_passes_above_most``, LATENCY and the record's pass count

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

Rules of the interface specification
------------------------------------

Every rule of the interface specification that a test must check is listed below by the section that
states it, with the tests that check it. A test named ``top_NAME`` runs in the top-level testbench, and
the other names are the make targets of the unit testbenches. Where a rule names a cycle that the ports do
not show, the unit test that drives the unit's inputs directly checks it, and the table says so. A rule
that no test checks is marked none, with the reason.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Rule
     - Section
     - Tests
   * - ``tready`` is high outside reset, and a beat is taken whenever ``tvalid`` is high, also after a pause in
       mid-row
     - Data stream
     - every top-level test, ``top_tvalid_pause``, ``top_errors``
   * - Blocks are framed by ``tlast`` also while the decoder is disabled, and a one-beat block is legal
     - Framing
     - ``top_header_pairing``, ``top_enable_mid_traffic``, ``top_commit_one_beat_block``,
       ``top_header_candidates_at_first_beat``
   * - A mark at least 137 bytes from the accepted mark opens row ``rA + max(1, round(d / 182))``
     - Framing
     - ``ingest``, ``framing_sweep``, ``top_slipped_bytes_and_marks``, ``top_short_row``
   * - A closer mark is held, and the held mark is decided against the next mark by ``e(d') < e(d)``
     - Framing
     - ``framing_sweep``, ``top_one_short_row``, ``top_false_marks_early_in_row``,
       ``top_cut_row_then_false_mark``
   * - A mark near the grid of ``P`` re-anchors row ``rA``
     - Framing
     - ``framing_sweep``, ``top_false_marks_late_in_row``, ``top_false_mark_before_inserted_byte``
   * - The first mark of a block whose first beat is unmarked is placed by its distance alone
     - Framing
     - ``framing_sweep_stray``, ``top_stray_bytes_before_row_0``
   * - A mark on the ``tlast`` beat is disregarded
     - Framing
     - ``top_mark_on_last_beat``, ``top_tlast_mark_truncated_block``
   * - Bytes past column 181 and past row 207 are discarded, and ``rows_received`` counts the rows opened
     - Framing
     - ``top_mark_past_last_row``, ``top_false_mark_in_last_row``
   * - Missing and lost rows hold zeros where no byte reached them
     - Framing
     - ``top_truncated_block``, ``top_zero_lost_rows``, ``top_raw_mode_at_block_boundaries``
   * - A block is flagged and counted over-length above ``ROWS * COLS`` beats, and only then
     - Framing
     - ``top_one_beat_over_length``, ``top_mark_on_last_beat``, ``top_mark_past_last_row``,
       ``top_random_truncated_and_long_blocks_seed3``, ``ingest``
   * - A header presented in reset is taken in the first cycle after it
     - Header stream
     - ``top_first_cycle``, ``top_reset_busy``, ``top_reset_mid_block``
   * - A block takes the newest header accepted after the previous first beat and up to its own, the
       others are stale, counted and flag the record
     - Header stream
     - ``top_header_pairing``, ``top_enable_mid_traffic``, ``top_header_candidates_at_first_beat``
   * - A header accepted in a first-beat cycle is a candidate of that block, and one accepted later
       belongs to the next block
     - Header stream, Meeting requests
     - ``top_header_candidates_at_first_beat``, ``top_commit_back_to_back``, ``top_header_pairing``
   * - A block without a candidate is dropped without a record
     - Header stream
     - ``top_missing_header``, ``top_irq``
   * - A tag at or above ``STREAMS``, or for a ring without slots, is invalid
     - Header stream
     - ``top_stream_without_ring``
   * - A block of a disabled decoder is discarded and counted and consumes its header
     - Admission and drops
     - ``top_header_pairing``, ``top_enable_mid_traffic``, ``top_first_cycle``
   * - Drops for want of a buffer or a syndrome bank leave a drop record
     - Admission and drops
     - ``top_no_buffer``, ``top_queue_full``, ``top_commit_one_beat_block``,
       ``top_header_candidates_at_first_beat``
   * - With one engine, a block is dropped for ``ENGINE_BUSY`` when the last kept block's decode-complete
       comes after ``T + 1``
     - Admission and drops
     - ``top_engine_busy_truncated_block`` and ``top_engine_busy_at_tlast_boundary`` in
       ``top_axi64``
   * - With one engine, a decode-complete at ``T`` or ``T + 1`` keeps the block
     - Meeting requests
     - ``top_engine_busy_at_tlast_boundary`` in ``top_axi64``, ``ingest``
   * - A block takes its preferred engine if it is free and the other is free soon, else the other engine
       under the same conditions, else it is dropped for ``ENGINE_BUSY``
     - Engines and hand-off
     - ``top_truncated_block_leaves_engine_for_full_blocks``, ``top_engine_busy_with_both_engines_busy``,
       every back-to-back test
   * - A decode-complete of the engine that a block does not prefer, at ``T`` or ``T + 1``, gives the block
       that engine, and at ``T + 2`` the block is dropped
     - Engines and hand-off, Meeting requests
     - ``top_block_takes_other_engine_completing_at_tlast``
   * - A decode-complete of the engine that a block prefers, at ``T`` or ``T + 1``, gives the block that
       engine while the other engine is free soon, and at ``T + 2`` the block is dropped
     - Engines and hand-off, Meeting requests
     - ``top_block_takes_preferred_engine_completing_at_tlast``
   * - A block that ends before the last kept block's hand-off is dropped, and one that ends in the cycle
       of that hand-off takes the other engine
     - Engines and hand-off, Meeting requests
     - ``top_block_ends_in_previous_handoff``, ``top_commit_one_beat_block``,
       ``top_statistics_window_past_eight_blocks``
   * - A block takes the lowest free bank at its first beat, a bank is free from ``T + L + 1`` or
       ``T + D0 + 1``, and a block that finds all three held is dropped for ``NO_BANK``
     - Syndrome banks, Meeting requests
     - ``top_no_bank_with_three_banks_held``, ``top_bank_taken_in_its_first_free_cycle``, ``ingest`` and
       ``ingest_one_engine`` (one-beat blocks in the last held and the first free cycle of a bank, after a
       decode-complete and after a drop for ``ENGINE_BUSY``)
   * - Blocks that complete out of arrival order wait for the older blocks, and two decode-completes and
       a drop reaching ``T + D0`` in one cycle are all served in arrival order
     - Indices, Meeting requests
     - ``top_later_block_completes_first_waits_in_order``, ``top_three_blocks_ready_in_one_cycle``,
       ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
   * - A commit refuses 0 and every pass count above 12, or above 6 with one engine, and keeps the active
       count
     - Configuration and commit
     - ``top_commit_refuses_pass_counts_out_of_range`` in the default build, ``top_p4_streams1`` and
       ``top_axi64``,
       ``top_irq``
   * - A buffer whose clear ends in a first-beat cycle is free only from the next cycle
     - Meeting requests
     - ``storage_pool`` (cases ``first_beat_before_clear_end``, ``first_beat_at_clear_end`` and
       ``first_beat_after_clear_end``, each also with a spare buffer)
   * - Every codeword of every pass is decoded under the captured pass count and policy
     - Passes
     - ``top_latency``, ``top_row_10_erasures``, ``top_row_11_erasures``, ``top_col_2e_f_16``,
       ``top_col_2e_f_17``
   * - A ``FAILED`` row pass takes every failed column of the previous column pass while there are at most
       ``ROW_PARITY`` of them, also in a build with fewer column than row parity symbols
     - Passes
     - ``model``
   * - Acceptance needs the degree, the root count over valid positions and ``2 L_r - f`` within the parity
     - Acceptance
     - ``engine_p4``, ``engine_p8``, ``engine_p16``, ``top_shortened_root``, ``top_parity_errors``
   * - A lost row keeps its mark until a column pass ends with at most ten failed columns
     - Lost rows
     - ``top_lost_row_third_pass``, ``top_zero_lost_rows``
   * - More than 16 rows lost or missing at the hand-off keep every lost mark to the end of the block
     - Lost rows
     - ``model``, ``top_commit_one_beat_block``, ``top_random_truncated_and_long_blocks``
   * - Every column is failed and counted while any row carries a lost mark after the last pass
     - Bitmaps and counts
     - ``model``, ``framing_sweep_stray``, ``model_framing_gaps``, ``top_stray_bytes_before_row_0``
   * - Bitmaps and counts describe the block as delivered, also in raw mode
     - Bitmaps and counts
     - every record, ``top_bitmaps_of_delivered_block``, ``top_17_failed_rows``, ``top_raw_boundary``
   * - The bitmaps of a raw block also mark the rows and columns failed at the hand-off, and its counts
       are those of corrected mode
     - Bitmaps and counts
     - ``model``, ``top_raw_block_with_lost_rows``, ``top_raw_boundary``, ``top_raw_mode_at_block_boundaries``
   * - Every byte written equals the byte sent at its position or lies in a row or column that the record
       marks failed
     - Delivered bytes
     - the delivered-bytes check in every top-level test, ``top_raw_block_with_lost_rows``,
       ``framing_sweep_stray``, ``model_framing_gaps``
   * - A raw block is compared with the bytes received, and a position that received no byte must lie in
       a failed row or column
     - Delivered bytes
     - the delivered-bytes check, ``top_raw_block_with_lost_rows``, ``top_raw_mode_at_block_boundaries``,
       ``model``
   * - Rows stored one row late leave a lost row whose mark fails every column unless the column passes
       correct the shift
     - Delivered bytes
     - ``top_raw_block_with_lost_rows``, ``top_repeated_mark_with_inserted_byte``, ``framing_sweep_stray``,
       ``model_framing_gaps``
   * - A dropped or discarded block writes no data
     - Delivered bytes
     - every top-level test. A drop record's slot must hold no data burst, a decoded block's data bursts
       must cover its data area once, and no slot may hold data bursts without a record at the end of the
       test, so data written for a block discarded for a full ring fails one of the three checks.
   * - Every writer stores the check bits of the data it writes, and the clear writes the zero word
     - Memory protection
     - the invariant checker in every top-level test
   * - A read finds a word intact, corrects one flipped bit or finds it uncorrectable, and counts the
       read. The corrector scrubs a corrected word and poisons an uncorrectable one in corrected mode.
     - Memory protection
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``, ``top_memory_upsets_back_to_back``,
       ``top_memory_flip_smoke`` and the variants
   * - The corrector reads each word of a codeword's errata once, and the drain reads the data rows, or
       every word once in raw mode
     - Memory protection
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``, with counts worked from the
       specification at one pass
   * - The memory counters add a block's counts when the output is done with it, the corrector's alone
       for a block discarded at a full ring, and raise their causes on a nonzero count
     - Memory protection, Event counters, Interrupts
     - ``top_memory_upsets_back_to_back`` and every memory test
   * - INJECT is captured at the first beat, equal positions flip one bit, a position of 137 or more
       flips nothing, a word the ingest never writes is not flipped, and INJECT is zero after reset
     - Memory protection
     - ``top_memory_injection_corrected``, ``top_memory_injection_raw``, ``top_memory_reset_with_injection``
   * - A block with ``memory_error`` delivers the bytes that the reads leave
     - Delivered bytes, Memory protection
     - the delivered-bytes check, which compares such a block with the model's prediction
   * - Syndromes, flags and accepted words at every pass boundary, and the raw buffer unchanged after the
       hand-off
     - Syndrome invariants
     - the invariant checker in every top-level test, ``checker-faults``
   * - Decode-complete comes exactly ``L`` after ``T``, and LATENCY reads ``L`` of the active pass count
     - Latency
     - every record, ``top_latency``, ``top_latency_every_pass_count``, every variant, ``regs``
   * - Blocks are served one at a time in arrival order, and no record is visible before its data
     - Output
     - every top-level test, ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
   * - Slot addresses, the data and record areas of both modes, and no write elsewhere in the slot
     - Rings and slots
     - every record, ``top_raw_mode_at_block_boundaries``
   * - The producer index advances and wraps when the record's response returns
     - Indices
     - every top-level test, ``top_ring_full``, ``top_ring_index_limits``
   * - A ring is full when ``(producer + 1) mod slots`` equals the consumer index, and a ring of one slot
       is always full
     - Indices
     - ``top_ring_full``, ``top_ring_index_limits``, ``dma_dvd_128``
   * - A consumer write of ``slots`` or more is ignored, and so is one while ``RING_SWITCH`` is set
     - Indices
     - ``top_ring_index_limits``, ``top_ring_change``, ``dma_dvd_128``
   * - The ring-full check is made three cycles after the later of the cycle in which the block is ready
       and the cycle in which the output finished the block before it. It sees a consumer write whose
       access phase lies at least two cycles before it.
     - Indices, Meeting requests
     - ``top_consumer_write_meets_ring_full_check``, ``top_ring_full``, ``top_ring_index_limits``,
       ``top_random_single_framing_faults``, ``top_random_truncated_and_long_blocks``, ``top_long_b2b4``,
       ``top_long_b2b6`` and their other seeds, in which consumer indices are written at random. The
       model works out the check cycle of every block from the decode-complete, the first beat or
       ``tlast`` of a drop, the record responses and its own discards, and takes each consumer write
       from its access phase on the bus. Every outcome is predicted, and a record that the model does
       not expect or a missing one fails the test.
   * - Data in ascending addresses, the record after every data response, then the producer index
     - Write order
     - ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``, every top-level test
   * - The drain time is the cycle of the last data response. At 128 bits a block drains within 5,243
       cycles in corrected mode and 5,919 in raw mode while AW and W are each ready at least every other
       cycle and each response returns within 256 cycles of its burst's last beat
     - Write order
     - every record, ``dma_dvd_128`` for corrected blocks with AW and W stalled at random. No test drives
       the alternating stalls that bring a block to the bound or times a raw block, so the two figures
       are derived from the burst, outstanding and response limits and not measured
   * - Burst type, ID, size, length, 4 KB boundary, eight outstanding, W after AW, strobes, stable payloads
       and the AW fields
     - Bursts
     - the memory model in every top-level test, ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
   * - An error response sets the record's flag for data, raises the event once and still advances the
       producer index
     - Error responses
     - ``top_write_error``, ``dma_dvd_128``
   * - Record fields, reserved bytes and the contents of a drop record
     - Record layout, Dropped blocks
     - every record, ``top_queue_full``, ``top_no_buffer``
   * - A drop record is refused when twelve wait, also when one leaves in the same cycle, and is counted
       under its reason as well
     - Dropped blocks, Meeting requests
     - ``top_queue_full``, ``top_ring_change_after_refused_drop``, ``dma_dvd_128``
   * - A ring change takes effect at the first block that captured it, restarts the indices, keeps
       OLD_PRODUCER and sets ``RING_SWITCH`` and the record flag
     - Ring change
     - ``top_ring_change``, ``top_two_ring_changes_slow_clear``, ``top_two_ring_changes_early_clear``,
       ``top_commit_back_to_back``
   * - The first ring after reset is adopted without a switch
     - Ring change
     - ``top_ring_change_after_refused_drop``, ``top_ring_change_idle_streams``
   * - ``RING_PENDING`` is set by the commit, captured by the first block with a record and cleared when the
       output takes that block, and a refused drop record captures nothing
     - Ring change
     - ``top_ring_change_after_refused_drop``, ``top_ring_change_back_before_capture``, ``regs``
   * - A ring change is refused while ``RING_SWITCH`` is set or after a block captured the pending change,
       also when the commit meets that block's first beat
     - Ring change, Meeting requests
     - ``top_commit_refused``, ``top_ring_change_meets_first_beat``, ``regs``
   * - A change to a ring without slots ends a pending change
     - Ring change
     - ``top_ring_change_without_slots``
   * - A switch meeting a clear of ``RING_SWITCH`` keeps the bit, and a switch meeting a consumer write
       restarts the index at 0
     - Ring change, Meeting requests
     - ``dma_dvd_128``, ``dma_dvd_256`` and ``dma_small_64``, with the cases
       ``switch_clear_before_ring_switch``, ``switch_clear_at_ring_switch`` and
       ``switch_clear_after_ring_switch`` for the clear and ``consumer_write_before_ring_switch``,
       ``consumer_write_at_ring_switch`` and ``consumer_write_after_ring_switch`` for the consumer
       write. The switch cycle is the cycle of the stream's ``ring_reached_o`` pulse, which the top
       level cannot see. ``regs`` (case ``RING_SWITCH clear meets a switch``) checks the clear through
       the register block as well.
   * - Reset empties the queue, forgets the rings and abandons bursts in flight
     - Output, Reset
     - ``top_reset``, ``top_reset_busy``, ``dma_dvd_128``
   * - PREADY is low in reset and in the first cycle after it, and every other transfer has no wait state
     - Bus protocol
     - ``top_first_cycle``, ``top_reset_busy``, ``regs``
   * - A read returns the value of its setup cycle
     - Bus protocol
     - ``regs``, ``top_sync``, ``top_interrupt_cause_meets_its_clear``
   * - An unmapped word reads zero with PSLVERR, and a write to it or to a read-only register is refused and
       changes nothing
     - Bus protocol
     - ``regs``, ``top_register_access_refused``
   * - PSTRB and PPROT are ignored
     - Bus protocol
     - ``top_partial_strobes_write_whole_word``
   * - Stream words past the build's stream count are unmapped
     - Bus protocol
     - ``top_register_access_refused`` in the one-stream build (``top_p4_streams1``)
   * - Field widths, reset values and the W1C and W1S types, with zeros that change nothing
     - Register map
     - ``regs``, ``top_register_access_refused``
   * - A commit takes effect at the end of the first cycle from its access phase that is free of an open
       block or is a ``tlast`` cycle
     - Configuration and commit
     - ``top_commit_back_to_back``, ``top_commit_one_beat_block``, ``top_commit_in_last_beat``,
       ``top_commit_in_first_beat``, ``regs``
   * - A second request while one is pending is merged with it
     - Configuration and commit
     - ``top_commit_merged_with_second_request``, ``regs``
   * - A shadow write is included if its access phase comes before the effect, and the commit never takes
       effect in the cycle after it
     - Configuration and commit
     - ``top_commit_deferred_by_late_shadow_write``, ``regs``
   * - The commit checks of passes, all six policies, ring layouts and ring switches, and their
       COMMIT_STATUS bits
     - Configuration and commit
     - ``top_commit_refused``, ``top_irq``, ``regs``
   * - A refused commit leaves both copies and sets COMMIT_ERROR, and one that takes effect sets
       COMMIT_DONE and clears COMMIT_STATUS
     - Configuration and commit
     - ``top_commit_refused``, ``top_irq``
   * - A consumer write reaches the output in the cycle after its access phase
     - Rings (Registers)
     - ``regs``
   * - ``irq_o`` is high while a cause is set together with its enable
     - Interrupts
     - ``top_irq``, ``top_interrupt_cause_meets_its_clear``, ``regs``
   * - A cause sets its bit in the cycle after the event, and a cause in the access phase of its clear
       leaves the bit set
     - Interrupts, Meeting requests
     - ``top_interrupt_cause_meets_its_clear``, ``regs``
   * - COMMIT_DONE, COMMIT_ERROR, PRODUCER and DROP are raised by their events
     - Interrupts
     - ``top_irq``, ``top_ring_index_limits``
   * - RING_SWITCH and THRESHOLD are raised by their events
     - Interrupts
     - ``top_ring_change_after_refused_drop``, ``top_statistics_window_past_eight_blocks``, ``regs``
   * - WRITE_ERROR is raised by an error response
     - Interrupts
     - ``regs``. ``top_write_error`` checks the counter and the record flag only.
   * - Each counter counts its event pulses, also in consecutive cycles
     - Event counters
     - counters compared with the model in the top-level tests, ``regs``
   * - Counters stop at all ones
     - Event counters
     - ``regs``
   * - A counter read meeting an increment returns the value before it
     - Meeting requests
     - ``regs`` (case ``counter read meets its event``), every counter
   * - The timebase reads zero in the first cycle after reset and counts every cycle
     - Timebase
     - every record, ``regs``
   * - A sync edge loads TIME_LOAD in the cycle after E2, and only a rising edge loads
     - Timebase
     - ``top_sync``, ``regs``
   * - A sync input held high through reset loads once after reset
     - Timebase
     - ``top_sync_held_through_reset``
   * - A TIME_LO read latches the high word, and one that meets a load returns the count of its setup cycle
     - Timebase, Meeting requests
     - ``top_sync``, ``regs``
   * - Totals and eight-block window sums per stream, drop records left out, and STAT_FILL
     - Statistics
     - ``top_statistics_window_past_eight_blocks``, ``top_errors``, ``regs``
   * - A record issued in cycle ``t`` is added at the end of ``t + 1``
     - Statistics
     - ``regs``
   * - A window sum that rises above its threshold sets STAT_CROSSED and THRESHOLD once, and a sum that
       stays above raises nothing more
     - Statistics
     - ``top_statistics_window_past_eight_blocks``, ``regs``
   * - Totals stop at all ones
     - Statistics
     - ``regs``
   * - A clear of STAT_CROSSED meeting a crossing leaves the bit set
     - Statistics, Meeting requests
     - ``regs`` (case ``STAT_CROSSED clear meets a crossing``)
   * - The logic leaves reset on the second edge after ``rst_ni`` rises, and no transfer is taken in reset
     - Reset
     - ``top_reset``, ``top_reset_busy``, ``top_first_cycle``
   * - After reset the decoder is disabled, and a data beat in the first cycle is taken
     - Reset
     - ``top_first_cycle``, ``top_reset_busy``
   * - A block that starts while the buffers are cleared after reset is dropped for ``NO_BUFFER`` or
       discarded
     - Reset
     - ``top_block_during_buffer_clear``, ``top_first_cycle``

Cycles of the registers, limits of the rings and windows past eight blocks
--------------------------------------------------------------------------

These tests check rules of the table above that had no top-level test or only a loose one. The commit
tests plan the cycle of every beat and watch the bus as described in the previous section, and the
interrupt test plans the cycle of one block's ``tlast`` the same way. Each test is short and runs in the
default build, and ``top_register_access_refused`` also runs in the one-stream build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Shown by
   * - COMMIT_DONE raised by a commit that takes effect at a ``tlast`` cycle ``T``. INT_STATUS read with its
       setup phase in ``T`` shows the bit clear and in ``T + 1`` set. A clear with its access phase in
       ``T - 1`` or ``T`` leaves the bit set, and one in ``T + 1`` clears it. ``irq_o`` follows the bit.
     - ``top_interrupt_cause_meets_its_clear``
     - setup and access cycles checked against the plan
   * - A pending commit with CTRL written two cycles before a ``tlast`` takes effect there. With CTRL
       written in the cycle before the ``tlast``, it takes effect at the next block's ``tlast``.
     - ``top_commit_deferred_by_late_shadow_write``
     - effect cycle, records compared with the model
   * - Two COMMIT writes with a CTRL write between them, in one block, give one commit with the later
       CTRL value, and no second commit follows.
     - ``top_commit_merged_with_second_request``
     - effect cycle, COMMIT_DONE after the next ``tlast``
   * - COMMIT written in the first-beat cycle of a full block takes effect at that block's ``tlast``.
     - ``top_commit_in_first_beat``
     - effect cycle, records compared with the model
   * - A ring change committed in the first-beat cycle of a block that captures an earlier pending change
       is refused at that block's ``tlast``, for a full block and for a one-beat block.
     - ``top_ring_change_meets_first_beat``
     - COMMIT_STATUS compared with the model, ``c_commit_refused``
   * - Ten decoded blocks and one drop record of one stream. The window sums cross their thresholds, stay
       above them, fall when the heavy block leaves the window and cross again.
     - ``top_statistics_window_past_eight_blocks``
     - statistics and STAT_CROSSED compared with the model after every block
   * - A ring of one slot discards every block. Consumer writes of 4, 9 and 65,535 to a four-slot ring are
       ignored, and a write of 2 frees it.
     - ``top_ring_index_limits``
     - ``c_discard_ring_full``, CONSUMER and PRODUCER compared with the model
   * - A full four-slot ring is freed by one consumer write whose access phase is two cycles before, one
       cycle before or in the cycle of the ring-full check, so the write reaches the output one cycle
       before, in or one cycle after the check. Only the first is seen. This is done for four kinds of
       block:

       * a decoded block that reaches an idle output, checked at ``T + L + 3``,
       * a decoded block of 400 beats that waits for the record response of a stream 1 block ahead of
         it, checked three cycles after that response,
       * a one-beat block dropped for ``NO_BUFFER``, while the buffers of a decoded block and three
         one-beat blocks dropped for ``ENGINE_BUSY`` are cleared after their discard, checked four cycles
         after its first beat. The decoded block runs two passes with one engine and twelve with two, so
         that the idle engine is kept for a full block and the one-beat blocks are dropped,
       * a one-beat block dropped for ``ENGINE_BUSY`` after the block ahead has been discarded, checked
         at ``T + D0 + 3``.

       The testbench plans each check cycle from the port events. Once the design has missed a write, it
       must miss every later one.
     - ``top_consumer_write_meets_ring_full_check``
     - a ``[case]`` line per write, the model's check cycle against the plan, the model's outcome against
       the design's, the drop counts of the model, the counts of writes reaching the output one cycle
       before, in and one cycle after a check (each nonzero), COUNT_DISCARDED_RING_FULL and PRODUCER
       compared with the model
   * - Headers accepted in the first-beat cycles of a full and two one-beat blocks sent back to back, with
       a stale header for the first two. Both one-beat blocks end before the hand-off of the full block and
       leave drop records for ``ENGINE_BUSY``.
     - ``top_header_candidates_at_first_beat``
     - ``c_stale_header``, ``c_record_multi_header``, records compared with the model
   * - Reads and writes of unmapped words, writes to read-only registers, zero writes to INT_STATUS and
       COMMIT, and a write of ones to the read-only PENDING bit. In the one-stream build the words of
       stream 1 are unmapped as well.
     - ``top_register_access_refused``, also in ``top_p4_streams1``
     - PSLVERR and read data of every access
   * - Raw mode switched on by a COMMIT in a ``tlast`` cycle and off in mid-block, with an inserted byte
       and a cut row in the raw blocks.
     - ``top_raw_mode_at_block_boundaries``
     - effect cycles, raw data areas compared with the model
   * - The whole configuration written and committed with every strobe off and PPROT 111, then with
       strobes 1010.
     - ``top_partial_strobes_write_whole_word``
     - every shadow register read back, ACTIVE_CTRL and a record compared with the model
   * - ``sync_i`` raised before a reset and held high for 2,000 cycles after it. The timebase is loaded
       with the reset TIME_LOAD of zero once, within four cycles of the reset, and not again while
       ``sync_i`` stays high or when it falls. The specification gives no exact cycle for this load.
     - ``top_sync_held_through_reset``
     - TIME_LO against the setup cycle of each read
   * - A short block ends two cycles, one cycle and no cycle before the decode-complete of the block ahead
       of it. With one engine it is dropped for ``ENGINE_BUSY`` in the first case and kept in the other
       two. With two engines it prefers the idle engine and is kept in all three.
     - ``top_engine_busy_at_tlast_boundary``, also in ``top_p4_streams1`` and ``top_axi64``
     - ``c_drop_engine_busy``, records and counters compared with the model
   * - A block sent to an enabled decoder about 100 cycles after reset, while the buffers are cleared, is
       dropped for ``NO_BUFFER``. A block sent after the clear is decoded.
     - ``top_block_during_buffer_clear``
     - ``c_drop_no_buffer``, records and counters compared with the model

Random framing faults and block lengths
---------------------------------------

These tests send random blocks in quick succession and check every delivered block twice. The record and
data are compared with the model as in every top-level test. The testbench also keeps the data bytes of
each block as the transmitter sent them, works out the rows that each fault loses from the table of common
faults in section Framing of the interface specification, and fails if the model's framing disagrees. After
the last record it finds each record in its ring by the header and checks the record and the data rows
against its own knowledge of the stimulus, without the model.

A fault is placed in row ``r`` and costs the rows below. A missing mark is the start mark of row ``r + 1``,
so row ``r`` runs on into the next.

.. list-table::
   :header-rows: 1

   * - Fault in row ``r``
     - Rows lost
   * - Byte inserted before byte 1 to 181
     - ``r``
   * - Byte 1 to 181 dropped
     - ``r``
   * - Missing mark
     - ``r`` and ``r + 1``
   * - False mark 1 to 136 bytes into the row
     - ``r``
   * - False mark 137 to 181 bytes into the row
     - ``r`` and ``r + 1``
   * - Row cut to 1 to 136 bytes
     - ``r`` and ``r + 1``
   * - Row cut to 137 to 181 bytes
     - ``r``

A block cut after one byte of row ``R`` ends on the mark of row ``R``, which is disregarded on the ``tlast``
beat. Row ``R - 1`` then receives 183 bytes and is lost, and ``R`` rows are received.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Tests
     - Stimulus
     - Checked without the model
   * - ``top_random_single_framing_faults`` (seed 1), ``top_random_single_framing_faults_seed2`` (seed 2)
     - Twelve blocks over four streams, 3 to 64 idle cycles apart. Each block has errors and flagged
       errors in up to 40 random rows, each row within ``2e + f <= 10``, and zero to three faults in rows 3
       to 204, at least three rows apart. The faults take turns over the seven cases of the table above,
       each at a random offset within its case. Every third block runs one pass and has one fault or more,
       and the others run two to six passes, each pass count committed while the block before is open. AW
       and W are stalled half the time, and responses return within 256 cycles.
     - Rows received, the lost-rows and over-length flags and the rows with first-pass errors. The failed
       rows lie among the faulted rows and the row after each, and at one pass they are exactly the lost
       rows. Every data row outside the lost rows is delivered as sent, and every data row where the model
       corrects the block. COUNT_OVER_LENGTH equals the number of blocks with more than ``ROWS * COLS``
       beats.
   * - ``top_random_truncated_and_long_blocks`` (seed 1), ``top_random_truncated_and_long_blocks_seed3``
       (seed 3)
     - Two trains of eight blocks, at one and at three passes, each first beat in the cycle after the
       previous ``tlast``. Each block is sent full, cut at a row boundary or in mid-row from row 10 on, or
       runs 1 to 546 bytes past row 207 with the first extra byte marked or unmarked. At three passes a
       short block can be dropped for ``ENGINE_BUSY``, as the model predicts.
     - The same record fields for every decoded block and COUNT_OVER_LENGTH. At one pass the failed rows
       are exactly the lost and missing rows, and every data row outside them is delivered as sent.

While the blocks are sent, the testbench writes the consumer index of a random stream of the four, 1 to
3,000 cycles apart in ``top_random_single_framing_faults`` and 1 to 750 cycles apart in
``top_random_truncated_and_long_blocks``. A third of the writes fill the ring, so blocks are discarded
for a full ring in mid-traffic, and each discard must match the model.

You run the four with ``make run-top_random_single_framing_faults`` and the other targets of
``TOP_RUNS_RANDOM``. Each prints one ``[case]`` line per block with its faults and the rows they lose,
and one more for every mismatch, giving the block, its faults, the field and the expected and observed
values.

In the second train of the run at seed 3, a block that runs 165 bytes past row 207 follows a short block
dropped for ``ENGINE_BUSY`` and is dropped for ``NO_BANK`` at its first beat. The run therefore checks that
COUNT_OVER_LENGTH also counts a block that is never stored.

Random framing double faults
----------------------------

This test sends blocks that each carry two framing faults in the same row, and checks that the design
places every row where the model places it. Each fault lies at byte ``k`` of row ``r`` as sent, where ``A``
is the beat that carries or should carry the row's start mark.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fault in row ``r``
     - Byte ``k``
   * - Inserted byte
     - A random byte inserted before byte ``k``
     - 1 to 181
   * - Dropped byte
     - Byte ``k`` dropped
     - 1 to 181
   * - Missing mark
     - The start mark of row ``r`` itself removed, so row ``r - 1`` runs on into row ``r``
     - 0
   * - False mark
     - A start mark on byte ``k``
     - 2 to 136 or 137 to 180, half the time each
   * - Cut row
     - Row ``r`` cut to ``k`` bytes
     - 1 to 136 or 137 to 181, half the time each
   * - Repeated mark
     - The start mark repeated on the byte after ``A`` or on the byte before the next row's mark
     - 1 or 181

The missing mark differs from the one in the single-fault test, so that row 0 can start without a mark
and row 207 can lose its own mark. The test uses 19 pairs: the 15 pairs of two different kinds, and two
inserted bytes, two dropped bytes, two false marks and two repeated marks. A row cannot lose its mark twice
or be cut twice. The pairs are numbered in the order of the table, first kind ahead of second, from 0 (two
inserted bytes) to 18 (two repeated marks). When one fault cuts the row, the other lies ahead of the cut,
and two faults that are not insertions never fall on the same byte.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Tests
     - Stimulus
     - Checked
   * - ``top_random_double_framing_faults`` (seed 1), ``top_random_double_framing_faults_seed2`` (seed 2)
     - Twelve blocks over four streams at four passes, 3 to 64 idle cycles apart. Each block has errors and
       flagged errors in up to 40 random rows, each row within ``2e + f <= 10``, and one pair of faults.
       The blocks take the pairs in turn, seed 1 from pair 0 and seed 2 from pair 12, so the two seeds run
       every pair. Blocks 1, 6 and 11 carry their pair in rows 0, 206 and 207 and the others in a random
       row from 1 to 205. Blocks 3, 7 and 11 are raw, each mode committed while the block before is open.
       AW and W are stalled half the time, and responses return within 256 cycles.
     - The record and data against the model, as in every top-level test. The model keeps every row ahead
       of row ``r - 1`` intact and in place. The rows received, the lost-rows flag, both bitmaps and the
       sent row held by every delivered row equal the model's, and the over-length flag follows the beat
       count.

The testbench keeps the bytes of each block as sent, before its faults. A stored or delivered row holds
sent row ``i`` when at least half of its bytes equal those of row ``i``. A row that the model keeps intact
but that holds another sent row, or no single one, is misplaced. Section Framing allows this for some
pairs, for example a start mark repeated on either byte with an inserted byte, a missing mark with a row
cut to fewer than 91 bytes, and a false mark 137 bytes or more into a row that is cut short a few bytes
after it. When the design misplaces the same rows as the model, the test passes and prints the block, the
pair and the rows misplaced. Any other difference fails the test. Its ``[case]`` lines give the marks
around the faulted row as offsets from ``A``, the beat count, and the model's rows received, lost rows and
bitmaps against those of the record.

A raw block whose bitmaps differ from the model's only by rows and columns that were failed at the hand-off
(section Bitmaps and counts of the interface specification) is reported on a line of its own, apart from
the placements. The model comparison still fails for it.

You can rerun one pair in a single block with the plusargs below, added to the command of the
``run-top_random_double_framing_faults`` target:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+pair_blocks=N``
     - Sends ``N`` blocks instead of twelve
   * - ``+pair=P``
     - Gives every block pair ``P``
   * - ``+pair_row=R``
     - Places the pair in row ``R``
   * - ``+pair_first_offset=K``, ``+pair_second_offset=K``
     - Places the first or second fault of the pair at byte ``K``
   * - ``+pair_errors=0``
     - Leaves out the byte errors and erasure flags
   * - ``+pair_raw=0``, ``+pair_raw=1``
     - Sends every block in corrected or in raw mode

Resets under traffic
--------------------

This test asserts reset at random instants while blocks with errors stream in over four streams. Each
reset is followed by a register read and write set up in the first cycle after reset, a header that is
presented through the reset and taken in the first cycle, and traffic that resumes at a block boundary
once the buffers have been cleared. The model is reset with the design, so every later record, data byte,
counter, producer index, statistic and time is compared with the model as in any other test. In every
cycle, in reset and out of it, the testbench also checks both ``tready`` outputs, PREADY, ``aw_valid``,
``w_valid`` and ``b_ready`` against sections Reset, Bus protocol and Bursts of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Shown by
   * - Eight resets in one run of about 30 blocks, at one to four passes. The instants are in mid-block,
       while a header is presented, between a header and its first beat, during the decode, during a
       drain with bursts and responses outstanding and in the ``tlast`` cycle, each at least once. Three
       resets last one cycle and one lasts 3,000. Every reset in mid-block or during the decode cuts a
       register write in its access phase. After two of the resets a short block starts in the first
       cycle, which takes the presented header and is discarded because the decoder is disabled.
     - ``top_random_resets_under_traffic``
     - a ``[case]`` line per reset with the state it cut, port outputs checked in every cycle, register
       reset values, records compared with the model

Memory protection
-----------------

These tests flip bits of the stored buffer words in two ways. A test programs INJECT in the shadow
configuration, and every block captures it at its first beat. The testbench also plans upsets for a block
when it makes it (a word and one of the 137 stored bits each), and writes them into the data and check
macro models of the block's buffer in the cycle of its hand-off. That is after the ingest's last write and
before the corrector's first read. The model is given the block's injection and upsets, and predicts the
record's ``memory_corrected``, ``memory_uncorrectable`` and ``memory_error``, the delivered bytes, the two
counters and the two interrupt causes. Every record, data area and counter is compared with the model as
in every top-level test, and each memory test ends by reading both counters and INT_STATUS. No word holds
more than two flipped bits.

The injection tests send one block per case. Every block carries the same error pattern: 17 rows fail
pass 1, so the column pass runs errors-only, corrects columns 20 to 70 and fails columns 2, 5 and 178, and
pass 3 corrects those three with erasures. Row 0 then makes its last fix and row 1 its first in word 11,
and row 8 makes two fixes in word 91. Words are given for the default geometry.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Case
     - Word
     - Stored bits
     - Passes, corrected
     - Passes, raw
   * - One data bit of a data word (row 20), with the second position at 255, which flips nothing
     - 230
     - 37
     - 1
     - 4
   * - Two data bits of a data word
     - 230
     - 3, 70
     - 4
     - 6
   * - One check bit of a data word, both positions equal
     - 230
     - 130
     - 6
     - 1
   * - Two check bits of a data word
     - 230
     - 131, 136
     - 1
     - 6
   * - A data bit and a check bit of a data word
     - 230
     - 60, 133
     - 4
     - 1
   * - One data bit of a word of parity row 200
     - 2278
     - 90
     - 6
     - 4
   * - Two data bits of a word of parity row 200
     - 2278
     - 12, 101
     - 1 (own test)
     - 6
   * - One data bit of the word of both pass-3 fixes of row 8
     - 91
     - 21
     - 4
     - 6
   * - Two data bits of the word of the last fix of row 0 and the first of row 1
     - 11
     - 3, 70
     - 6
     - 4
   * - One data bit of a word of row 205, in a block cut after row 200
     - 2333
     - 44
     - 6
     - 1
   * - Two data bits of a word of row 101, skipped because the mark of row 101 is missing
     - 1150
     - 5, 120
     - 1
     - 4

Where the specification alone gives the counts, the test checks the model against them: zero for a word
that the ingest never writes and for a parity-row word that no read finds in corrected mode, and at one
pass one read of the word by the drain. Every other case must be read at least once. Each block prints a
``[case]`` line with the model's counts and whether its invariants are off.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Tests
     - Stimulus
     - Checked
   * - ``top_memory_injection_corrected``, ``top_memory_injection_raw``
     - The cases above, one block each, sent 64 idle cycles apart except that the cut block waits for
       the block ahead to complete.
     - Records, data, counters and causes against the model, and the counts worked from the
       specification
   * - ``top_memory_double_flip_in_unread_parity_word``
     - Two data bits of word 2278 in corrected mode at one pass, where no read finds the word.
     - As above, with no read counted and the block's invariants off
   * - ``top_memory_upsets_back_to_back``
     - 40 blocks over eight streams, 64 idle cycles apart at the most passes sustained, in corrected
       mode and raw from block 20, by a commit timed in mid-block. Each block has random errors, four
       rows of six errors that the column pass fixes, and up to three upsets in distinct words, single or
       double, half of them in words of those four rows and the rest anywhere in the buffer. AW
       and W are stalled half the time, responses return within 256 cycles, and consumer indices are
       written at random, so blocks are discarded for a full ring.
     - Every upset made, no drop, flips read in more than a quarter of the blocks, some blocks with the
       invariants off, records, counters, causes and producer indices against the model
   * - ``top_memory_reset_with_injection``
     - Reset 20,000 cycles into a block captured with INJECT enabled. In the first cycle after reset
       INJECT is read and a short block starts, and after the clear one clean block is sent with INJECT
       enabled at two passes.
     - INJECT reads zero after reset and back as written, the first-cycle block is discarded, and the
       clean block's one corrected read is found by the drain
   * - ``memory_flip_smoke`` in ``top_p4_streams1``, ``top_p16_axi256``, ``top_axi64`` and ``top_small``
     - A corrected block at two passes with one injected data bit, two upset data bits in a word that
       the column pass fixes and one upset check bit, then a raw block with two injected check bits and
       one upset data bit.
     - Corrected and uncorrectable reads in both blocks, records, counters and causes against the
       model

Two decode engines
------------------

These tests run in the default build, which has two engines. Most of them plan the cycle of every first
beat and ``tlast`` before they queue the blocks, so that each ``tlast`` falls on the decode-complete, the
hand-off or the bank release that the case needs. Each header is presented in the first-beat cycle of its
block. For every block the test prints the model's engine, bank, ENGINE_BUSY rule and ready cycle,
counted from the first block's ``tlast``, and checks them against the rules of section Engines and
hand-off of the interface specification. Once the records have landed it checks the design's own records
for the case: a drop with the right reason, a kept block, equal decode times or the order of the records.
The engine that decodes a block is not visible at the ports, so the design shows it only through the
blocks that it keeps and drops. A block is steered onto an engine by a short one-pass block sent ahead of
it, which takes the other engine.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Tests
     - Stimulus
     - Checked
   * - ``top_truncated_block_leaves_engine_for_full_blocks``
     - The sequence of the specification's table at twelve, eight and six passes: full block A, block B
       cut to 1,000 beats, full blocks C and D, 64 idle cycles apart, with engine 1 idle when A ends.
     - B dropped for ``ENGINE_BUSY`` at twelve and eight passes because engine 0 is not free soon, and
       kept on engine 1 at six. C and D kept, no ``NO_BANK`` drop.
   * - ``top_three_blocks_ready_in_one_cycle``
     - A at twelve passes, four passes committed in A, B ending at ``L(12) - L(4)`` after A, C cut to end
       at ``L(12) - D0``, then two full blocks D and E. D starts once C has freed its bank.
     - A, B and C ready in one cycle in the model, A and B with equal decode times in their records, C's
       drop record, every record in arrival order and D and E decoded
   * - ``top_commit_refuses_pass_counts_out_of_range``, also in ``top_p4_streams1`` and ``top_axi64``
     - Commits of every pass count from 0 to 15, each from an active count of four, and a block of 2,000
       beats after each.
     - COMMIT_STATUS, ACTIVE_CTRL, CTRL read back, LATENCY, the record's pass count and its decode time
   * - ``top_block_takes_other_engine_completing_at_tlast``
     - X at twelve passes, Y at two passes 64 idle cycles behind it, and Z of 3,000 beats ending 0, 1 and
       2 cycles before Y's decode-complete, while X holds the engine that Z prefers.
     - Z kept on Y's engine with the decode-complete at ``T`` and ``T + 1``, dropped with it at ``T + 2``
   * - ``top_block_takes_preferred_engine_completing_at_tlast``
     - X at twelve passes, Y at eight passes 64 idle cycles behind it, and Z of 3,000 beats ending 0, 1 and
       2 cycles before X's decode-complete, while Y decodes on the other engine and completes within
       ``ROWS * COLS + 1`` cycles of Z's ``tlast``. Each engine takes X in turn.
     - Z kept on X's engine, which it prefers, with the decode-complete at ``T`` and ``T + 1``, dropped with
       it at ``T + 2``
   * - ``top_block_ends_in_previous_handoff``
     - A block P of 1,000 beats at four passes and a block Q of ``D0 / 2`` beats ending one cycle before
       and in the cycle of P's hand-off.
     - Q dropped for ``ENGINE_BUSY`` before the hand-off and kept on the engine that P left in its cycle
   * - ``top_no_bank_with_three_banks_held``, ``top_bank_taken_in_its_first_free_cycle``
     - Two short blocks decode at two passes and a third, cut to ``D0 / 2`` beats, is dropped for
       ``ENGINE_BUSY``. A fourth block starts in the last held cycle or in the first free cycle of the
       first decoding block's bank, or of the dropped block's bank, while the two other banks are held.
     - ``NO_BANK`` in the last held cycle, the freed bank taken in the first free cycle
   * - ``top_later_block_completes_first_waits_in_order``
     - Eight blocks back to back at 12, 4, 12, 12, 1, 12, 4 and 4 passes, each count committed while the
       block before is open, AW and W stalled half the time.
     - Three later blocks complete first in the design's records, and every record lands in arrival order
       and equal to the model, no drop. The drain times rise in arrival order, and each equals the cycle of
       the block's last data response. Each block's first write burst comes no earlier than the cycle in
       which the model has the block reach the output, and after the response to the previous record.
   * - ``top_engine_busy_with_both_engines_busy``
     - Two full blocks at twelve passes, a block of 1,000 beats, and a full block sent once the short
       block has freed its bank. The short block keeps its buffer until the output has passed the two
       blocks ahead of it, so the last block takes the fourth buffer.
     - The short block dropped for ``ENGINE_BUSY`` with neither engine free, the last block kept on the
       engine of the first
   * - ``top_reset_with_both_engines_decoding``
     - Three full blocks at twelve passes, reset 20,000 beats into the third with the next stream's header
       presented, a header held through the reset, then an access on every port in the first cycle after
       reset and two blocks after the clear.
     - Both engines decoding at reset in the model, the first-cycle checks of ``top_reset_busy``, the two
       later blocks on engines 0 and 1
   * - ``top_corner_cases_on_engine_1``
     - The corner blocks of ``top_row_10_erasures``, ``top_row_11_erasures``, ``top_col_2e_f_16``,
       ``top_col_2e_f_17``, ``top_lost_row_third_pass`` (four-pass part), ``top_parity_errors``,
       ``top_shortened_root`` and ``top_17_failed_rows`` at twelve passes, twice, each block on engine 0 in
       one round and on engine 1 in the other.
     - The traces of the corner tests, the engine of each block, and exactly twelve pass boundaries
       checked by the invariant checker for every decoded block
   * - ``top_memory_flips_on_both_engines``
     - Four blocks back to back at twelve passes in corrected mode with INJECT on one data bit, then four
       in raw mode with INJECT on two data bits of word 11, each block with the fix pattern of the
       injection tests and upsets of one bit, two data bits and one check bit.
     - Flips of both classes read on both engines, records, counters and causes against the model
   * - ``top_latency_every_pass_count``, also in every variant
     - Two blocks at every pass count from 1 to 12, or 1 to 6 with one engine. With two engines they
       are sent back to back at the counts the build sustains, and above them the second block ends
       ``R * C`` cycles or less before the first one's decode-complete, so that it is kept on the other
       engine.
     - LATENCY against the model's ``L``, and every record's decode time ``L`` after its ``tlast``
   * - ``top_long_b2b12`` (seeds 1 and 2), ``top_long_b2b8``
     - As ``top_long_b2b4``, at twelve passes with 40 blocks over eight streams, and at eight passes
       with 12 blocks over two streams, starting with the two error patterns that eight passes leave
       uncorrectable. With eight streams few rings would be adopted early enough for the random consumer
       writes to fill one, and the first block of a stream is never discarded for a full ring.
     - No drop, every record, byte and time against the model

The ``top_axi64`` variant is built with one engine, so it also runs
``top_engine_busy_truncated_block`` and ``top_engine_busy_at_tlast_boundary``, whose cases need one
engine. In the default build and in ``top_p4_streams1`` the truncated block of the first test takes the
idle second engine, and the second test expects every block kept.

Confidence-weighted erasures
----------------------------

Every top-level test drives a reliability on every beat. The reliabilities come from the model's
channel function, which draws them from a seed of its own and biases errored bytes low, so the blocks and
errors of each test are those of release 1.2. With cutoff 0 and no ``WEIGHTED`` pass every release-1.2 test
therefore shows that the reliability changes nothing. Every record's policy word and CONFIDENCE value are
compared with the model in every test.

The tests below set the cutoff and the limits and choose ``WEIGHTED`` for some passes. Each asks the
model for its trace and fails if the trace does not show the case, and each notes its case for a cover
point (``c_weighted_*`` in ``dv/top/tb_top.sv``). Blocks sent back to back alternate between the engines,
so each case runs on both.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_weighted_row_limit_leaves_parity``
     - a row with 11 flags under ``WEIGHTED`` at k = 10 and k = 9, which erases 8 and leaves two parity
       symbols free
   * - ``top_weighted_column_limit_leaves_parity``
     - 17 failed rows at F = 16 and F = 15, which erase 14 of them
   * - ``top_weighted_column_pass_takes_highest_scores``
     - more failed rows than F, where the rows chosen by score differ from the lowest-numbered ones
   * - ``top_weighted_commit_back_to_back_records``
     - commits of the cutoff and limits between back-to-back blocks, with every record's settings checked
   * - ``top_weighted_row_list_overflow_with_ties``
     - rows with more candidates than the list holds, with tied ranks
   * - ``top_weighted_row_at_capacity_and_one_past``
     - a row with k erasures and ``(10 - k) / 2`` errors, and one symbol past
   * - ``top_weighted_cutoff_and_limit_ends``
     - cutoff 0 and 8, and k and F at 0
   * - ``top_weighted_lost_row_ranks_first``
     - a lost row beside failed rows, which ranks first in the failed-row list
   * - ``top_weighted_many_failed_rows``
     - 17 and 40 failed rows under ``FAILED`` and under ``WEIGHTED``
   * - ``top_weighted_corner_cases``
     - the corner cases of the requirements under ``WEIGHTED`` (a row with 10 erasures, a column with
       ``2e + f`` of 16, one symbol past each, a lost row that only the second row pass clears, errors in
       parity bytes, seventeen failed rows)
   * - ``top_weighted_mixed_policies_twelve_passes``
     - every policy mixed over twelve passes
   * - ``top_weighted_reset_mid_block``
     - a reset in mid-block in weighted mode while the next stream's header arrives, and a register access
       in the first cycle after reset
   * - ``top_weighted_commit_refuses_confidence``
     - commits of cutoff 9 and of limits above the parity counts, refused with COMMIT_STATUS.CONFIDENCE
   * - ``top_small_weighted_small_geometry``
     - weighted row and column passes at the small geometry

The fifteen cover points are ``c_weighted_row_limit``, ``c_weighted_col_limit``,
``c_weighted_score_order``, ``c_weighted_commit_records``, ``c_weighted_list_ties``,
``c_weighted_row_capacity``, ``c_weighted_cutoff_ends``, ``c_weighted_lost_row``,
``c_weighted_many_failed_rows``, ``c_weighted_corner_cases``, ``c_weighted_mixed_policies``,
``c_weighted_small_geometry``, ``c_weighted_reset_mid_block``, ``c_weighted_commit_refused`` and
``c_weighted_invariants``, in the order of the table, the last one noted when a weighted block passes the
syndrome invariants at every pass boundary.

The syndrome invariants are checked at every pass boundary in all of these tests. The unit tests
``ranked_list_row``, ``ranked_list_failed_rows`` and ``ranked_list_small`` check the ranked list against a
sorted copy of every entry inserted since the last clear, in every cycle and at three sizes, and the
``ranked_list`` proof shows at a small size that the list always holds the lowest-ranked entries seen, in
order. The ``ingest`` and ``ingest_one_engine`` runs with ``+weighted_cases`` check ranks, row lists,
scores, ranked pass-1 failure lists and pass-1 cuts against the ingest reference, and ``scheduler_p8``,
``scheduler_p4``, ``scheduler_p16`` and ``scheduler_engine1`` check the weighted later passes of both engines
against the scheduler reference and the block model. ``make weighted-comparison`` decodes 12 channel
blocks at each of 1,000, 1,500, 2,000 and 2,500 byte errors under flags only and under eight weighted
settings (cutoff 2 or 3, ``WEIGHTED`` in every pass or in the row passes only, the limits at the parity
counts or at 8 and 14) in the model, and prints the rows and columns left failed and the blocks
miscorrected. Flags only also decodes blocks of its own, drawn from a separate seed stream, so that it
decodes as many blocks (384) as the weighted settings together. It is a measured figure, not a pass or
fail, and takes about half a minute of processor time. Run ``weighted_comparison 1 trace`` from the
build's test folder to print every word that a miscorrected block accepted wrongly, with its erasures and
their ranks, its cut, the errors it held and its decode, and give that output to
``dv/scripts/trace_weighted.py``, which decodes each word again in reedsolo and fails if any differs.

The ``scheduler``, ``scheduler_engine1`` and ``scheduler_row_parity`` proofs show that the scheduler's
failed list holds every failure of a pass up to ``max(ROW_PARITY, COL_PARITY)``, in rank order, and that
a ``FAILED`` row pass gives every row that is not lost the failed columns of the pass before when there
are at most ``ROW_PARITY`` of them. They run at the small build and with 8 row and 4 column parity bytes
(Formal proofs, section Failed list).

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

The cover points of the two engines are set by the tests from the design's own records and registers, once
the model has shown that the stimulus made the case. Each fires for one cycle when its test sees the case.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Shown when
     - Test that must hit it
   * - ``c_engine_reserve_drop``
     - B is dropped for ``ENGINE_BUSY`` with engine 1 idle, and C and D are kept
     - ``top_truncated_block_leaves_engine_for_full_blocks``
   * - ``c_engines_complete_together``
     - two records carry the same decode time
     - ``top_three_blocks_ready_in_one_cycle``
   * - ``c_three_ready_one_cycle``
     - a drop for ``ENGINE_BUSY`` reaches ``T + D0`` in that cycle, and every later record lands
     - ``top_three_blocks_ready_in_one_cycle``
   * - ``c_commit_passes_above_most``
     - COMMIT_STATUS.PASSES is set by a count above the build's most
     - ``top_commit_refuses_pass_counts_out_of_range``
   * - ``c_other_engine_at_tlast``
     - a block is kept with the other engine's decode-complete at its ``tlast`` or one cycle later
     - ``top_block_takes_other_engine_completing_at_tlast``
   * - ``c_preferred_engine_at_tlast``
     - a block is kept with its preferred engine's decode-complete at its ``tlast`` or one cycle later
     - ``top_block_takes_preferred_engine_completing_at_tlast``
   * - ``c_tlast_before_handoff``, ``c_tlast_at_handoff``
     - a block ending before the last kept block's hand-off is dropped, and one ending in its cycle is
       kept
     - ``top_block_ends_in_previous_handoff``
   * - ``c_no_bank_three_held``
     - a block is dropped for ``NO_BANK`` in the last held cycle of a bank
     - ``top_no_bank_with_three_banks_held``
   * - ``c_bank_first_free_cycle``
     - a block is admitted in the first free cycle of the only free bank
     - ``top_bank_taken_in_its_first_free_cycle``
   * - ``c_completion_out_of_order``
     - later blocks complete first and drain after the older ones
     - ``top_later_block_completes_first_waits_in_order``
   * - ``c_engine_busy_both_busy``
     - a block is dropped for ``ENGINE_BUSY`` while both engines decode, and the next one is kept
     - ``top_engine_busy_with_both_engines_busy``
   * - ``c_reset_both_engines_decoding``
     - a reset cuts two decoding blocks, and both engines decode again after it
     - ``top_reset_with_both_engines_decoding``
   * - ``c_corner_on_engine_1``
     - a corner block decoded on engine 1 lands
     - ``top_corner_cases_on_engine_1``
   * - ``c_memory_on_engine_1``
     - a block on engine 1 counts flips of both classes
     - ``top_memory_flips_on_both_engines``
   * - ``c_latency_most_passes``
     - every block at the most passes completes ``L`` after its ``tlast``
     - ``top_latency_every_pass_count``
   * - ``c_sustained_most_passes``
     - a long run at the most passes keeps every block
     - ``top_long_b2b12``
   * - ``c_sustained_eight_passes``
     - a long run at eight passes keeps every block and leaves some rows failed
     - ``top_long_b2b8``

The four cover points of memory protection classify every buffer read at the ports of the buffer pool,
two cycles after its request, with a syndrome that the testbench computes from the columns of the
interface specification. The testbench marks a word as poisoned when the corrector writes it with the
syndrome 0x003, and forgets the mark when the word is written again or its buffer is drained. It notes the
mode of each block at its hand-off. It also counts the corrected and the uncorrectable reads that it
classifies, and every memory test checks both totals against the model's counters once each block is
done, which gives a count of the reads that does not come from the model.

.. list-table::
   :header-rows: 1

   * - Cover point
     - A read of the corrector or the output that
     - Tests that must hit it
   * - ``c_memory_single_read``
     - finds one flipped bit
     - the injection tests, ``top_memory_upsets_back_to_back``, ``memory_flip_smoke``
   * - ``c_memory_double_read``
     - finds an uncorrectable word that the corrector has not poisoned
     - the injection tests, ``top_memory_upsets_back_to_back``, ``memory_flip_smoke``
   * - ``c_memory_poisoned_read``
     - finds a word that the corrector wrote back poisoned
     - ``top_memory_injection_corrected``, ``top_memory_upsets_back_to_back``, ``memory_flip_smoke``
   * - ``c_memory_raw_read``
     - finds a flipped bit in a raw-mode block
     - ``top_memory_injection_raw``, ``top_memory_upsets_back_to_back``, ``memory_flip_smoke``

The hits below were counted by ``scripts/coverage.py`` over the runs of the memory tests alone, at seed 1
(``make run-top_NAME``).

.. list-table::
   :header-rows: 1

   * - Test
     - ``c_memory_single_read``
     - ``c_memory_double_read``
     - ``c_memory_poisoned_read``
     - ``c_memory_raw_read``
   * - ``top_memory_injection_corrected``
     - 3
     - 4
     - 2
     - 0
   * - ``top_memory_injection_raw``
     - 5
     - 7
     - 0
     - 12
   * - ``top_memory_double_flip_in_unread_parity_word``
     - 0
     - 0
     - 0
     - 0
   * - ``top_memory_upsets_back_to_back``
     - 183
     - 147
     - 128
     - 308
   * - ``top_memory_reset_with_injection``
     - 1
     - 0
     - 0
     - 0
   * - ``top_memory_flip_smoke``
     - 3
     - 2
     - 16
     - 2

The unit testbenches of the scheduler, the pool, the store, the ingest and the output DMA have cover points
of their own, mostly for the cases of the second engine. Each is set from the signals of the unit, or from the
testbench's record of its blocks where the signals do not show the case.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Shown when
     - Tests that must hit it
   * - ``c_twelve_passes_engine0``, ``c_twelve_passes_engine1``
     - a block of twelve passes completes on the scheduler of that engine
     - ``scheduler_p8`` and the other lane counts, ``scheduler_engine1``
   * - ``c_other_engine_handoff_in_decode``
     - a hand-off to the other engine arrives while the scheduler decodes
     - ``scheduler_p8``, ``scheduler_engine1``
   * - ``c_engine1_pass1_rows_ignored``
     - pass-1 rows are offered to engine 1, which is built without the pass-1 port, while it decodes
     - ``scheduler_engine1``
   * - ``c_two_decoding_to_draining``
     - the decode-completes of both engines move two buffers to draining in one cycle
     - ``storage_pool``
   * - ``c_both_correctors_one_cycle``
     - both corrector ports access the pool in one cycle
     - ``storage_pool``
   * - ``c_ingest_engines_and_output_own_buffers``
     - the ingest, every engine of the build and the output each own a buffer
     - ``storage_pool``, ``storage_pool_one_engine``
   * - ``c_three_banks_written_one_cycle``
     - the ingest and the correctors of both engines write three different banks in one cycle
     - ``storage_store``
   * - ``c_freed_bank_bound_at_decode_end``, ``c_other_bank_bound_at_decode_end``
     - the ingest binds the bank that a decode frees, or another bank, in the cycle in which the decode ends
     - ``storage_store``, ``storage_store_one_engine``
   * - ``c_first_beat_meets_bank_release``, ``c_bank_taken_first_free_cycle``
     - a first beat falls in the cycle of a decode-complete, and the next block takes the freed bank
     - ``ingest``, ``ingest_one_engine``
   * - ``c_first_beat_at_drop_handoff``, ``c_first_beat_after_drop_handoff``
     - a first beat falls at ``T + D0`` of a block dropped for ``ENGINE_BUSY``, and the next block takes its
       bank at ``T + D0 + 1``
     - ``ingest``, ``ingest_one_engine``
   * - ``c_two_completions_one_cycle``, ``c_three_ready_marks_one_cycle``
     - both engines complete in one cycle, alone and with a drop that reaches ``T + D0``
     - ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
   * - ``c_completion_ahead_of_older_block``
     - a block completes while an older block still decodes
     - ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
   * - ``c_arrival_as_only_record_leaves``
     - a record arrives in the cycle in which the only record in the output queue leaves it
     - ``dma_dvd_128``, ``dma_dvd_256``, ``dma_small_64``
