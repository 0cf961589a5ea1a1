Dandenong-ECC interface specification
======================================

Dandenong-ECC decodes DVD-geometry product codes. You stream ECC blocks of 208 rows by 182 bytes into it at
up to one byte per cycle, each block preceded by a 64-bit header, and it writes the corrected 192 by 172
data bytes of every block, followed by a status record, into a descriptor ring in system memory through an
AXI4 write master. Two decode engines take alternate blocks, so a block can run up to twelve correction
passes while blocks arrive back to back. Software configures it through APB4 registers and is told of
events by one interrupt. Everything runs in one clock domain.

This document specifies what is visible at the ports and in the registers. It is the reference for
verification. The microarchitecture is described in the design description.

Codes
-----

Rows are RS(182,172) codewords and columns RS(208,192) codewords over GF(2^8) with field polynomial
x^8+x^4+x^3+x^2+1 (0x11D), generator alpha = 2 and first consecutive root alpha^0. Byte ``c`` of a row is the
coefficient of x^(181-c) and byte ``r`` of a column the coefficient of x^(207-r), so parity columns are 172 to
181 and parity rows 192 to 207. This is the convention of the reedsolo package with ``prim=0x11D`` and
``fcr=0``. The parity rows must arrive in matrix order, with the recorded interleave already undone.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``ROWS``, ``COLS``
     - 208, 182
     - up to 255
     - Block geometry in bytes
   * - ``ROW_PARITY``, ``COL_PARITY``
     - 10, 16
     - even, up to 16
     - Parity symbols of the row and column codes
   * - ``CHIEN_LANES``
     - 8
     - 4 to 16
     - Positions tested per cycle by the Chien search (P)
   * - ``STREAMS``
     - 8
     - 1 to 8
     - Streams, each with its own ring
   * - ``AXI_DATA_WIDTH``
     - 128
     - 64, 128, 256
     - Write data width; ``axi_req_t`` and ``axi_rsp_t`` must match it
   * - ``ENGINES``
     - 2
     - 1, 2
     - Decode engines. One engine decodes, keeps and drops blocks as release 1.1 did, with two syndrome
       banks and at most six passes, and a commit of more passes is refused.

The rest of this document uses the default geometry in its figures. Every figure that depends on the
geometry is given as a formula too. The small geometry (``ROWS`` = 24, ``COLS`` = 20, ``ROW_PARITY`` = 4,
``COL_PARITY`` = 6, ``CHIEN_LANES`` = 4, ``STREAMS`` = 2, ``ENGINES`` = 2) is the smallest build that is
tested and used by the proofs.

Ports
-----

The request and response structs are type parameters of ``dnd_top``. Their default definitions are in
``dnd_pkg``, and ``dnd_typedef.svh`` declares AXI structs for other data widths.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - The one clock, 360 MHz in the reference flow
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset, released synchronously inside the block
   * - ``data_req_i``
     - in
     - ``data_req_t``
     - Data stream: ``tvalid``, ``tdata[7:0]``, ``tuser[4:0]``, ``tlast``
   * - ``data_rsp_o``
     - out
     - ``stream_rsp_t``
     - ``tready`` of the data stream
   * - ``header_req_i``
     - in
     - ``header_req_t``
     - Header stream: ``tvalid``, ``tdata[63:0]``
   * - ``header_rsp_o``
     - out
     - ``stream_rsp_t``
     - ``tready`` of the header stream
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 write master: AW, W and the B ready
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AW and W ready, B channel
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 requester signals
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - ``pready``, ``prdata``, ``pslverr``
   * - ``irq_o``
     - out
     - logic
     - Level interrupt, high while any enabled cause is pending
   * - ``sync_i``
     - in
     - logic
     - Asynchronous timebase sync pulse, of a minimum width (section Timebase)

Data stream
-----------

Each beat carries one byte. ``tuser[0]`` is the demodulator's erasure flag for the byte, ``tuser[1]``
marks the first byte of a row and ``tuser[4:2]`` gives the byte's reliability, from 0 (least reliable) to
7 (most reliable). A demodulator that has no reliability can drive any constant there, because the
reliability is used only when you select erasures by confidence (section Erasure candidates). ``tlast`` marks the last byte of a block. ``tready`` is high in every cycle
outside reset, so a beat is taken whenever ``tvalid`` is high. You may drop ``tvalid`` at any time, also in
mid-row, for any number of cycles.

Framing
~~~~~~~

Blocks are framed by ``tlast`` at all times after reset, also while the decoder is disabled. A block starts
with the first beat after a ``tlast`` or after reset and ends with its own ``tlast``. The cycle of the first
beat is the block's arrival time and the cycle of its ``tlast`` beat is ``T``. A one-beat block is legal.

Rows are indexed by position, so a slipped byte, a short row or a false mark costs one or two rows and
does not shift the rest of the block. The rules are as follows:

* The first beat opens row 0. Row 0 is intact only if the first beat carries the row-start mark.
* Let ``A`` be the beat of the last accepted mark (the first beat counts as accepted) and ``rA`` its row.
  A mark whose distance ``d`` from ``A`` is at least 137 bytes (three quarters of a row, rounded up) is
  accepted. It opens row ``rA + max(1, round(d / 182))``, where rounding is half up.
* A mark closer than 137 bytes to ``A`` is ignored, and the current row becomes lost. The ignored mark is
  held. A later held mark replaces an earlier one, and an accepted mark clears it.
* A mark that comes at least 137 bytes after the held mark, at distance ``d'`` from it, is decided by
  whichever of the two distances lies nearer a whole number of rows. Let ``e(x)`` be the distance of ``x``
  from the nearest multiple of 182, that is ``min(x mod 182, 182 - x mod 182)``. If ``e(d') < e(d)``, the
  held mark is taken to have opened row ``rA + 1``, and the new mark opens row
  ``rA + 1 + max(1, round(d' / 182))``. On a tie, or when ``e(d)`` is smaller, the new mark opens row
  ``rA + max(1, round(d / 182))`` and the held mark is dropped. The row that the held mark fell in stays
  lost. A held mark less than 137 bytes before the new mark plays no part.
* Let ``P`` be the accepted mark before ``A`` and ``rP`` its row. ``P`` exists once two marks of the block
  have been accepted, counting the first beat, and a held mark taken to have opened row ``rA + 1`` counts as accepted. An ignored
  mark ``M`` re-anchors row ``rA`` instead of being held when all of the following are true:

  * ``A`` was accepted off the row grid of ``P``, that is ``e(A - P) > 0``.
  * ``M`` lies at least as near that grid as ``A`` did, that is ``e(M - P) <= e(A - P)``.
  * ``M`` falls in row ``rA`` counted from ``P``, that is ``round((M - P) / 182) = rA - rP``.
  * ``M`` lies within two bytes of that grid, that is ``e(M - P) <= 2``.

  ``M`` then replaces ``A`` as the accepted mark of row ``rA``. Later distances are measured from ``M``,
  ``P`` is kept, and a held mark is dropped. Row ``rA`` stays lost because it saw an ignored mark, and its
  bytes continue at the next columns. An ignored mark that does not re-anchor is held.
* When the first beat carries no mark, the first mark of the block is placed by its distance ``d`` from
  the first beat alone. It has no minimum distance and is never ignored, and it opens row
  ``round(d / 182)``, which can be row 0. If it rounds to row 0, it re-anchors row 0. It becomes the
  accepted mark of row 0, row 0 stays lost because it opened without a mark, no mark is held and the
  block has no mark ``P`` yet. If it rounds to row 1 or more, it is accepted as the opening of that row
  like any other accepted mark, the rows skipped are lost and the first beat is its mark ``P``. Every
  later mark follows the rules above. A block whose first beat is marked never uses this rule.
* A row-start mark on the ``tlast`` beat is disregarded in every block. It is neither accepted nor held
  and does not make the current row lost, and its byte is stored in the current row like an unmarked
  byte.
* Bytes are stored in the current row at columns 0, 1, 2 and onward in arrival order. Bytes past column
  181 are discarded until the next accepted mark.
* A row is intact if it opened with an accepted mark, received exactly 182 bytes and saw no ignored mark.
  Every other row that was opened is lost, and so is every row skipped by an index advance.
* Rows from the last opened row plus one up to row 207 are missing when ``tlast`` arrives. Missing rows are
  lost rows that hold zeros.
* A byte that would fall in a row past row 207 is discarded. Bytes up to ``tlast`` still belong to the
  block.
* A block is flagged over-length when it has more than 37,856 beats (``ROWS * COLS``), and only then.
  The flag depends on the beat count alone, so a block with one inserted byte is flagged, and a block
  that discards bytes past row 207 within 37,856 beats is not.

The table shows how common faults in row ``r``, opened at ``A``, are resolved. The next true row start
comes at ``A + 182``, or at ``A + n + 182`` after a row cut to ``n`` bytes.

.. list-table:: Framing examples
   :header-rows: 1

   * - Fault in row ``r``
     - Rule used at the next mark
     - Rows lost
   * - False mark 1 to 45 bytes after ``A``, also a start mark repeated on the next byte
     - Distance from ``A`` (``e(182) = 0``)
     - ``r``
   * - False mark 46 to 136 bytes after ``A``
     - Distance from ``A`` (held mark less than 137 bytes before)
     - ``r``
   * - Row cut to ``n`` bytes, 1 to 136
     - Held mark (``e(182) = 0 < e(n + 182)``)
     - ``r`` and ``r + 1``
   * - Row cut to 137 bytes or more
     - Distance from ``A``
     - ``r``
   * - False mark 137 to 181 bytes after ``A``, also a start mark repeated on the byte before
     - The false mark opens row ``r + 1``, and the true mark re-anchors it (``e(182) = 0``)
     - ``r`` and ``r + 1``
   * - False mark 181 bytes after ``A``, and one byte inserted in row ``r``
     - The false mark opens row ``r + 1``, and the true mark at ``A + 183`` re-anchors it on a tie
       (``e(183) = e(181) = 1``)
     - ``r`` and ``r + 1``
   * - False mark 137 to 181 bytes after ``A`` in row 207, not on the ``tlast`` beat
     - The false mark opens a row past row 207, and the bytes after it are discarded
     - 207
   * - Row-start mark on the ``tlast`` beat, also the next block's row 0 mark one byte early
     - The mark is disregarded, so a block of exactly 37,856 beats keeps row 207 intact
     - none

Row indexing by distance cannot tell how many rows a run of short rows stood for. After a run of several
rows that are each shorter than 137 bytes, the rules above can place the following rows away from their
true position. A single short row, a slipped byte, a missing mark and a single false mark cost one or two
rows only.

Nor can the rules tell a row cut to one or two bytes from a row whose start mark is repeated and that also
holds an inserted byte. When a mark is held one or two bytes after ``A`` and the next mark comes 183 or 184
bytes after ``A``, the held mark is taken to have opened row ``r + 1`` whenever ``e(d') < e(d)``, as for a
cut row, and every later row is stored one row late. The common case is a start mark repeated on the byte
after ``A`` with one byte inserted in row ``r``, which gives marks at ``A``, ``A + 1`` and ``A + 183``. The
held-mark reading is kept because it serves a single fault (a short row), while the other reading serves
a double fault.

Stray bytes without a mark ahead of the row 0 mark cost row 0 only when there are at most 90
(``floor((COLS - 1) / 2)``) of them. From one more on, they cannot be told from a row 0 that was cut short
and lost its mark. The row 0 mark then opens row 1, and every later row is stored one row late.

Two faults in one row can shift the later rows as well. Examples are a repeated start mark on the byte
after ``A`` or on byte 181 together with an inserted byte, a false mark 150 bytes into a row with the next
mark 30 bytes late, a false mark from byte 137 on with the row cut a few bytes later, and a missing mark
together with a row cut to fewer than 91 bytes, which stores the later rows one row early. The shifted rows
are valid row codewords and are not reported failed, but their bytes do not fit the columns, so the
columns that hold them fail (section Delivered bytes).

Each byte is stored at byte offset ``r * 182 + c`` of the block. Positions that received no byte hold
zero. Lost rows therefore hold whatever bytes reached them and zeros elsewhere.

Header stream
-------------

A header is one 64-bit beat. Bits 63 to 56 carry the stream tag, and the rest is passed to the record
unchanged. ``tready`` is high in every cycle outside reset. A header presented while the block is in reset
is accepted in the first cycle after reset.

Headers identify blocks only by their order. A block's candidates are the headers accepted after the
previous block's first beat and no later than its own first beat, where a header accepted in the same
cycle as the first beat counts. The block takes the newest candidate. Every other candidate is stale. It is
discarded and counted, and the block's record carries the multiple-header flag. A header accepted after a
block's first beat belongs to the next block. A block with no candidate is dropped. A lost header therefore
costs one block and never shifts the pairing of later blocks.

The stream tag is valid if it is below ``STREAMS`` and the tagged stream's ring has a nonzero slot count in
the configuration that the block captured.

Admission and drops
-------------------

A block captures the active configuration at its first beat and keeps it until its record is written. At
the first beat the block is admitted if the decoder is enabled, it has a header with a valid stream tag,
a block buffer is free and a syndrome bank is free. An admitted block is then kept or dropped at its
``tlast``, depending on whether a decode engine can take it (section Engines and hand-off). Where that
decision looks at the last block, it means the last block that was kept, never a dropped one.

.. list-table::
   :header-rows: 1

   * - Case
     - Decided at
     - Outcome
   * - Decoder disabled
     - first beat
     - Discarded and counted, no record. The block still consumes its header.
   * - No header
     - first beat
     - Dropped and counted, no record
   * - Invalid stream tag
     - first beat
     - Dropped and counted, no record
   * - No free buffer
     - first beat
     - Dropped and counted, record with reason ``NO_BUFFER``
   * - No free syndrome bank
     - first beat
     - Dropped and counted, record with reason ``NO_BANK``
   * - No engine can take the block, or the last kept block's hand-off is still to come
     - ``tlast``
     - Dropped and counted, record with reason ``ENGINE_BUSY``
   * - Record queue full when a drop record is due
     - first beat
     - Counted only
   * - Ring full when the block's turn comes at the output
     - output
     - Discarded and counted, no record, the producer index does not move

When several of the first five cases hold, the first row that applies decides. Either of the last two
cases can also meet a block that an earlier row dropped, which is then counted under both and gets no
record.

At a pass count that the build sustains (section Latency), a run of full-length blocks at the block period
is never dropped for ``NO_BANK`` or ``ENGINE_BUSY``. In the default build it is not dropped for
``NO_BUFFER`` either while the output keeps to the drain time of section Write order. Only a truncated
block, a block that follows one, or a block that follows blocks at a pass count above the sustained one
can be dropped for ``ENGINE_BUSY``.

Engines and hand-off
~~~~~~~~~~~~~~~~~~~~

The decoder has ``ENGINES`` decode engines, numbered from 0. An engine decodes one block at a time, from
the block's hand-off at ``T + D0`` to its decode-complete at ``T + L`` (section Latency), and every block
is decoded by one engine alone. The two engines decode exactly alike, so the engine that a block takes
changes nothing in its data, its record or its times. It decides only which later blocks are kept.

An engine's last block is the last kept block that took it, and after reset an engine has none. At the
``tlast`` of an admitted block the decoder makes three checks, all in cycle ``T``:

.. list-table::
   :header-rows: 1

   * - Check
     - Holds when
   * - Hand-off
     - The last kept block's hand-off, in cycle ``Tp + D0`` where ``Tp`` is that block's ``tlast``, is in
       cycle ``T`` or earlier, or no block has been kept since reset
   * - Engine free
     - The engine has no last block, or the decode-complete of its last block is in cycle ``T + 1`` or
       earlier
   * - Engine free soon
     - The engine has no last block, or the decode-complete of its last block is in cycle
       ``T + ROWS * COLS + 1`` or earlier

The preferred engine is the one that the last kept block did not take. After reset it is engine 0, and
in a build with one engine it is always engine 0. The first of these rules that applies decides the
block:

#. If the hand-off check fails, the block is dropped for ``ENGINE_BUSY``.
#. If the preferred engine is free and the other engine is free soon, the block takes the preferred
   engine.
#. If the other engine is free and the preferred engine is free soon, the block takes the other engine.
#. Otherwise the block is dropped for ``ENGINE_BUSY``.

In a build with one engine there is no other engine, so rule 3 never applies and rule 2 asks only for
engine 0 to be free. A block is then kept exactly when the last kept block's decode-complete is in cycle
``T + 1`` or earlier. The hand-off check never decides there, because ``L`` exceeds ``D0``, so a block
that finds engine 0 free also ends after the last kept block's hand-off.

The preferred engine makes the blocks of a back-to-back run alternate between the engines, so each
engine has two block periods for its block. The second condition of rules 2 and 3 is the reserve. It keeps
a truncated block from taking the last free engine away from a full-length block behind it. A full-length
block that starts after ``T`` ends in cycle ``T + ROWS * COLS`` at the earliest, and it needs the engine
that this block leaves to be free by one cycle later.

The hand-off check keeps at most one kept block between its ``tlast`` and its hand-off at any time. Only
a block shorter than ``D0`` beats can fail it, because a longer block that starts after the last kept
block's ``tlast`` ends at or after that block's hand-off.

Note that a kept block counts as the last block of its engine from its own ``tlast`` on, although its
hand-off comes ``D0`` cycles later. A block whose ``tlast`` falls in the cycle of that hand-off passes the
hand-off check and finds that engine busy.

The table shows a truncated block at twelve passes in the default build, with engine 1 idle. Without
the reserve, block B would take engine 1, block C would find both engines busy, and block D would find
all three banks held.

.. list-table::
   :header-rows: 1

   * - Block
     - ``T``
     - Outcome
   * - A, full length
     - 0
     - Takes engine 0, decode-complete at 63,834
   * - B, 1,000 beats
     - 1,064
     - Dropped for ``ENGINE_BUSY``. Engine 1 is free, but engine 0 is not free soon (63,834 is after
       38,921).
   * - C, full length
     - 38,984
     - Takes engine 1, its preferred engine, decode-complete at 102,818
   * - D, full length
     - 76,904
     - Takes engine 0, whose last block completed at 63,834

Syndrome banks
~~~~~~~~~~~~~~

The decoder has ``ENGINES + 1`` syndrome banks, numbered from 0, which is three with two engines and two
with one. An admitted block takes the lowest-numbered bank that is free in the cycle of its first beat.
A kept block holds its bank through its decode-complete in cycle ``T + L``, and the bank is free from
cycle ``T + L + 1``. A block dropped for ``ENGINE_BUSY`` holds its bank through cycle ``T + D0`` (section
Latency), while its last syndrome updates are squashed, and the bank is free from cycle ``T + D0 + 1``. A
block whose first beat falls in the first free cycle of a bank can take that bank. A block dropped at its
first beat takes no bank.

A block that starts while every bank is held is dropped for ``NO_BANK``. A block sent straight after one
dropped for ``ENGINE_BUSY`` meets this rule when every other bank belongs to a block that has not
completed.

Decoding
--------

Passes
~~~~~~

A block is decoded in up to twelve alternating passes, or six in a build with one engine. Pass 1 is a row
pass that runs while the block arrives. The even passes (2, 4 and so on to 12) are column passes, and the
odd passes from 3 to 11 are row passes. The configured pass count (1 to 12, or 1 to 6 with one engine) is
captured at the first beat. Every codeword of every pass is decoded in index order, also when its
syndromes are already zero, so the decode time never depends on the data.

Each codeword is decoded for errors and erasures. The erasures given to a codeword depend on the pass
policy captured at the first beat:

.. list-table::
   :header-rows: 1

   * - Pass
     - Policy ``NONE`` (0)
     - Policy ``FLAGS`` (1)
     - Policy ``FAILED`` (2)
     - Policy ``WEIGHTED`` (3)
   * - 1 (rows)
     - errors only
     - all the row's candidates if there are at most 10, else errors only
     - not allowed
     - all ``n`` candidates if ``n`` is at most ``k``, else the ``min(k, 8)`` lowest-ranked
   * - 2, 4, 6, 8, 10, 12 (columns)
     - errors only
     - not allowed
     - all failed rows of the previous row pass if there are at most 16, else errors only
     - all ``n`` failed rows of the previous row pass if ``n`` is at most ``F``, else the ``min(F, 14)``
       highest-ranked
   * - 3, 5, 7, 9, 11 (rows)
     - errors only
     - as in pass 1
     - the failed columns of the previous column pass if there are at most 10, else errors only
     - as in pass 1

The figures in the table are those of the default build. In general 10 is ``ROW_PARITY``, 16 is
``COL_PARITY``, and the weighted choices keep at most ``ROW_PARITY - 2`` and ``COL_PARITY - 2``. The
limits ``k`` (0 to ``ROW_PARITY``) and ``F`` (0 to ``COL_PARITY``) are the ROW_LIMIT and COL_LIMIT fields of
CONFIDENCE, and ``n`` is the row's candidate count or the count of all failed rows of the previous row
pass. ``n`` counts as more than ``k`` when the row's overflow bit is set. When ``WEIGHTED`` leaves some
suspects out, it erases at most ``parity - 2`` of them, and the word's erasure list is cut. A word with as
many erasures as parity symbols has no parity to spare and is accepted whatever it holds, so the two
symbols left free are what finds an error among the suspects left out. A word with a cut list keeps them
for detection (section Acceptance). ``FAILED`` keeps the rule of release 1.2 exactly and is the reset policy of every pass after the first. The order of the
erasures given to a word does not change its decode.

Pass 1 decodes intact rows only. Lost and missing rows fail pass 1.

Erasure candidates
~~~~~~~~~~~~~~~~~~

Every stored byte has a rank, 0 if its erasure flag is set and 1 plus its reliability otherwise, so a
flag ranks below every reliability. A stored byte is a candidate when its rank is at most the cutoff
(the CUTOFF field of CONFIDENCE, 0 to 8). With cutoff 0, the reset value, the flagged bytes are the only
candidates and the decoder behaves exactly as release 1.2. Bytes that are not stored (past the row's last
column, in a row past the last row, or discarded for framing) are never candidates.

For each row the ingest keeps the ``ROW_PARITY`` lowest-ranked candidates in rank order, ties going to
the lower column. The candidate count is the number kept, and an eleventh candidate sets the row's
overflow bit. ``FLAGS`` uses the whole list of a row without overflow. ``WEIGHTED`` uses the first
entries of the list.

Each row also has a score, the sum of ``8 - rank`` over its stored bytes (0 to ``8 * COLS``), whatever the
cutoff. The score measures how unreliable the row was, and it ranks the failed rows of a row pass for a
``WEIGHTED`` column pass:

* rows that carry a lost mark come first, in row order,
* the other failed rows follow by falling score,
* rows of equal score go in row order.

The failed rows of every row pass are kept in this order, the first ``COL_PARITY`` of them with the count
of all. A ``FAILED`` column pass uses them all when the count is at most ``COL_PARITY``. The failed columns
of a column pass are kept in column order. The lists are built as the codewords fail, so the candidates,
scores and rankings change none of the decode times, and ``L`` is that of section Latency at every
setting.

Acceptance
~~~~~~~~~~

A codeword with ``f`` erasures is decoded by Berlekamp-Massey with erasure initialization, which yields a
locator Lambda and a register length ``L_r``. The word is accepted only if all of the following hold:

* the degree of Lambda equals ``L_r``,
* the Chien search finds exactly ``L_r`` roots among the codeword's valid positions,
* ``2 * L_r - f`` does not exceed the parity count,
* for a word whose erasure list was cut under ``WEIGHTED`` (section Passes), ``2 * L_r - f`` does not
  exceed the parity count less two.

The number of errors is ``e = L_r - f``. The fixes are computed by Forney's formula and applied only when
the word is accepted. A fix may have the value zero at an erased position. A root that falls in the
shortened part of the code is not among the valid positions, so the word fails the root count. A word that
is not accepted is left unchanged.

When you choose CONFIDENCE and POLICY, note that a list that fits within its limit is not cut. A
``WEIGHTED`` row with exactly ``k`` candidates at ``k = ROW_PARITY``, or a ``WEIGHTED`` column pass after
exactly ``F`` failed rows at ``F = COL_PARITY``, therefore gives its words as many erasures as parity
symbols, and such a word is accepted whatever it holds. Set ROW_LIMIT to at most ``ROW_PARITY - 2`` and
COL_LIMIT to at most ``COL_PARITY - 2`` (8 and 14 in the default build), so that no weighted word is given
more than ``parity - 2`` erasures. A cut word then keeps its two free symbols for detection, and a word
whose suspects all fit is decoded up to the full capacity, as under ``FLAGS``. ``FLAGS`` with exactly
``ROW_PARITY`` flags in a row, and ``FAILED`` after exactly as many failed rows or columns as the pass has
parity symbols, still give a word as many erasures as parity symbols, as in release 1.2. In the reference
model's channel comparison (four passes, 1,000 to 2,500 byte errors a block), weighted settings at the
reset limits miscorrected 3 of 192 block decodes, the same settings with ROW_LIMIT 8 and COL_LIMIT 14 none
of 192, and flags only none of 384 blocks.

Lost rows
~~~~~~~~~

A lost or missing row keeps a lost mark until a column pass ends with at most 10 (``ROW_PARITY``) failed
columns. While it carries the mark, the row fails every row pass without being decoded, counts as a
failed row for the next column pass and is reported failed. Once the mark is cleared, the row is decoded
like any other row.

If more than 16 (``COL_PARITY``) rows are lost or missing at the hand-off, every lost mark is kept to the
end of the block. The column code cannot restore more rows than it has parity bytes, so a column pass that
ends with few failures has then decoded the missing bytes wrongly. A block cut after a few rows, for
example, is decoded to zeros by an errors-only column pass.

Bitmaps and counts
~~~~~~~~~~~~~~~~~~

The record describes the block as delivered:

* A column is failed if its syndromes are not all zero after the last pass, and every column is failed if
  any row still carries a lost mark after the last pass. A lost row leaves bytes in every column that never
  arrived, and framing may have misplaced the rows around it (section Framing), so no column of such a
  block is reported good.
* A row is failed if its syndromes are not all zero after the last pass or it still carries a lost mark.
* ``rows_first_pass_errors`` counts the rows that were lost or missing or whose pass-1 syndromes were not
  all zero.
* ``rows_uncorrectable`` and ``cols_uncorrectable`` count the rows and columns failed after the last pass,
  so in corrected mode they are the populations of the two bitmaps.
* ``symbols_corrected`` counts the nonzero fixes of accepted codewords in all passes.
* ``erasures_used`` sums the erasure count ``f`` over every codeword decoded in every pass, accepted or
  not. A lost row that fails a row pass without decoding adds nothing.

In raw mode every count is the same as in corrected mode, except the memory counts of section Memory
protection. The bitmaps of a raw block also mark every row
and column that was failed at the hand-off (section Latency): every lost or missing row, every row that
pass 1 did not accept, and every column whose syndromes were not all zero at the hand-off. A raw block
holds the bytes as received, and a later pass can clear a lost row or a row misplaced by framing, so
without these marks the record would report bytes as good that were never received there.

Delivered bytes
~~~~~~~~~~~~~~~

Within the correction capability of the codes, the decoder never corrupts data without reporting it. Every
byte that the output writes for a block either equals the byte sent at its position or lies in a row or a
column that the block's record marks failed, unless the record's ``memory_error`` flag is set (section
Memory protection). A dropped or discarded block writes no data. Positions are those of the block as sent,
before any framing fault. For a raw block the written byte is compared with the byte received at its
position, which is the byte that framing stores there, a stray byte that takes a dropped byte's place
included. Only a position that framing leaves without a byte has no byte received, and whatever is written
there must lie in a failed row or column.

This rule also holds when framing places rows wrongly (section Framing). A row stored one row late is a
valid row codeword, so its row is not failed. A shift always leaves a row lost or missing, however, and
while that row keeps its lost mark every column is failed. A short shift that the column passes correct
clears the mark and leaves the bytes as sent.

Past that capability, a word given as many erasures as parity symbols is accepted whatever it holds
(section Acceptance), so it can carry a miscorrection of an earlier pass into the block without a failed
row or column. Such words are given by ``FLAGS`` to a row with exactly ``ROW_PARITY`` candidates, by
``FAILED`` after exactly ``ROW_PARITY`` failed columns or ``COL_PARITY`` failed rows, and by ``WEIGHTED``
when a list exactly fills a limit set to the parity count.

Syndrome invariants
~~~~~~~~~~~~~~~~~~~

The decoder keeps the syndromes of every row and column of the block it decodes, each with a nonzero
flag, and updates them with every fix instead of reading the buffer again. The rules below hold at every
pass boundary, which is the hand-off (section Latency) for pass 1 and the end of each later pass:

* The syndromes of every row and column equal those computed from the block's buffer with the
  conventions of section Codes. A row that received no byte has zero syndromes.
* The nonzero flag of a row or column is set exactly when its syndromes are not all zero.
* Every codeword accepted in the pass has zero syndromes.

Raw mode and lost rows are handled differently:

* In raw mode the buffer holds the block as it was received and must not change after the hand-off.
  The syndromes and flags are those of corrected mode, so the rules above apply to the buffer with
  the fixes of every codeword accepted up to that boundary added in.
* A row that carries a lost mark is never accepted in a row pass, even when its syndromes are zero. Its
  syndromes are those of the bytes it holds, like those of any other row, and column fixes update them.

The top-level testbench checks these rules at every pass boundary of every decoded block. The capacity
rule of section Acceptance is asserted in the engines and checked by the reference model for every
accepted codeword.

Latency
-------

Decode-complete of every kept block happens exactly ``L`` cycles after ``T``. ``L`` depends only on the
build parameters and the block's captured pass count, never on the data, the errors, the stream or the
engine that decodes the block. The record's decode time is the timebase value in that cycle.

The hand-off delay ``D0`` is the time from ``T`` to the cycle in which the decoder takes the block over
from the ingest, and every byte of the block has been written by then. With ``R = ROWS``, ``C = COLS``,
``Pr = ROW_PARITY``, ``Pc = COL_PARITY``, ``P = CHIEN_LANES`` and ``ceil`` and ``floor`` the usual integer
roundings:

* ``F = Pc + ceil(R / P) + 1 + Pr + ceil(C / P) + 1 + 10`` is the worst pass-1 decode time of a row,
* ``D0 = max(R + 8, F + C + 32)``.

``L`` for a block with ``n`` passes is ``D0 + 4`` plus the time of each later pass ``k`` from 2 to ``n``.
A column pass (``k`` even) has ``N = C`` codewords of length ``m = R`` with ``p = Pc`` parity symbols, and
a row pass (``k`` odd) has ``N = R`` codewords of length ``m = C`` with ``p = Pr``. Each pass uses these
figures:

* the solver's time per codeword ``K = p``, the Chien search's ``H = ceil(m / P)`` and the corrector's
  ``Q = 2 p``,
* one codeword through the whole decoder ``S = K + H + Q + 17``,
* the cost of a pass-1 row of the next block in the solver, ``cK = Pr``, and in the Chien search,
  ``cH = ceil(C / P)``.

The pass time is the largest of three bounds:

* the corrector bound ``S + (N - 1) Q + 2 (cK + cH)``,
* the solver bound ``W`` that solves ``W = S + (N - 1) K + (floor(W / C) + 2) cK``,
* the Chien bound ``W`` that solves ``W = S + (N - 1) H + (floor(W / C) + 2) cH``.

Each of the last two is found by starting from ``W = S + (N - 1) K`` (or ``H``) and applying the
right-hand side until the value stops changing. The term ``floor(W / C) + 2`` counts the rows of the next
block that can arrive during the pass, one more for the phase of their arrival and one left over from the
barrier.

The LATENCY register reads ``L`` for the active pass count. The table gives ``D0`` and ``L`` of the
default geometry at each tested number of Chien lanes, and of the small geometry (section Build
parameters), with the largest pass count that each build sustains back to back. A build with one engine
uses the values for one to six passes only.

.. list-table::
   :header-rows: 1

   * - Passes
     - P = 4
     - P = 8
     - P = 16
     - Small geometry
   * - ``D0``
     - 350
     - 301
     - 277
     - 85
   * - 1
     - 354
     - 305
     - 281
     - 89
   * - 2
     - 13,195
     - 6,254
     - 6,195
     - 376
   * - 3
     - 26,168
     - 11,821
     - 10,438
     - 612
   * - 4
     - 39,009
     - 17,770
     - 16,352
     - 899
   * - 5
     - 51,982
     - 23,337
     - 20,595
     - 1,135
   * - 6
     - 64,823
     - 29,286
     - 26,509
     - 1,422
   * - 7
     - 77,796
     - 34,853
     - 30,752
     - 1,658
   * - 8
     - 90,637
     - 40,802
     - 36,666
     - 1,945
   * - 9
     - 103,610
     - 46,369
     - 40,909
     - 2,181
   * - 10
     - 116,451
     - 52,318
     - 46,823
     - 2,468
   * - 11
     - 129,424
     - 57,885
     - 51,066
     - 2,704
   * - 12
     - 142,265
     - 63,834
     - 56,980
     - 2,991
   * - Sustained, two engines
     - 6
     - 12
     - 12
     - 4
   * - Sustained, one engine
     - 3
     - 6
     - 6
     - 2

The AXI width and the stream count do not change ``L``. Memory protection (section Memory protection) adds
no cycle to ``D0`` or ``L``, because the ingest encodes in the cycle before its write and the corrector
checks in its write cycle.

Blocks sent back to back, with 64-cycle gaps, end one block period ``B = R * C + 64`` cycles apart
(37,920 cycles in the default geometry and 544 in the small one). A pass count is sustained back to back
if the decoder keeps every block of such a run. For block ``k`` of the run, with its ``tlast`` in cycle
``T``, the rules of section Admission and drops ask for the following:

* With one engine, block ``k - 1`` must have completed by ``T + 1``, which holds if ``L <= B + 1``.
* With two engines, block ``k`` prefers the engine of block ``k - 2``, which is free if ``L <= 2 B + 1``.
  The engine of block ``k - 1`` must be free soon, which holds if ``L <= B + R * C + 1``. Block ``k + 3``
  starts in cycle ``T + 2 B + 65`` and needs the bank of block ``k``, which is free by then if
  ``L <= 2 B + 64``.

Because ``B`` exceeds ``R * C`` by 64 cycles, the free-soon bound is the smallest of the three. A pass
count is therefore sustained if ``L`` is at most ``B + 1`` with one engine (37,921 cycles, or 545 in the
small geometry) and at most ``B + R * C + 1`` with two engines (75,777 cycles, or 1,025). In the default
build the four buffers do not narrow this rule while the output keeps to the drain time of section Write
order, because the buffer of block ``k`` is needed again only at the first beat of block ``k + 4``,
``3 B + 65`` cycles after ``T``.

The default build meets the requirement of at most 20,000 cycles at four passes, and with two engines it
sustains twelve passes. A build with four Chien lanes sustains six passes with two engines and three with
one. It must run at those counts or fewer, or with longer gaps between blocks.

Memory protection
-----------------

Every 128-bit word of a block buffer is stored with nine check bits of a Hsiao (137,128) code, which
corrects one flipped bit of the stored word and detects two. Bit ``i`` of a stored word, for ``i`` below
128, is bit ``i mod 8`` of byte lane ``i / 8``, that is of the byte at buffer address ``16 w + i / 8`` in
word ``w``. Bits 128 to 136 are check bits 0 to 8.

Each bit has a 9-bit column. The column of check bit ``k`` is ``2^k``. The columns of data bits 0 to 83
are the 84 values with three bits set, in ascending order (7, 11, 13, 14, 19 and so on), and those of
data bits 84 to 127 are the first 44 values with five bits set, in ascending order (31, 47, 55 and so
on). Check bit ``k`` is the XOR of every data bit whose column has bit ``k`` set, so the zero word has
zero check bits. A read computes the syndrome, the XOR of the columns of every set bit of the stored
word:

* A zero syndrome finds the word intact.
* A syndrome equal to the column of one bit finds that bit flipped. The read corrects it, and counts as a
  corrected read.
* Any other syndrome finds the word uncorrectable. The word is used as read, and the read counts as an
  uncorrectable read. Every flip of two bits ends here, because every column has an odd weight.

Writes and reads
~~~~~~~~~~~~~~~~

Three units write the buffer, and each writes the check bits of the data it writes:

* The ingest writes every word that holds at least one byte of the block once, after its last byte has
  arrived. A byte position that receives no byte (section Framing) holds zero in that write. A word that
  receives no byte at all, such as a word wholly inside missing rows, is never written, so it keeps the
  zero word of the clear.
* The clear that follows every drain, and the clear after reset, write the zero word.
* In corrected mode the corrector of every pass from 2 on writes back every word it reads.

Two units read the buffer:

* In every pass from 2 on, for each accepted codeword with at least one fix, the corrector reads every
  word that holds a position of the codeword's errata, once per codeword. The errata are the erasures
  and the errors found, including erasures whose error value is zero. A word that holds two positions of
  the codeword is read once. In corrected mode it writes the word back with the codeword's fixes added
  and fresh check bits. A word read with one flipped bit is written back corrected, so the flip is gone.
  A word read as uncorrectable is written back poisoned: its data as read with the fixes added, and the
  check bits of that data XOR 0x003 (check bits 0 and 1), so that every later read finds it
  uncorrectable. In raw mode the corrector makes the same reads and writes nothing.
* The output reads the words of the data area, row by row. In corrected mode it reads, for each data row
  ``r``, the words ``floor(r C / 16)`` to ``floor((r C + C - Pr - 1) / 16)`` in ascending order, so a word
  that holds data bytes of two rows is read twice. In raw mode it reads every word of the buffer once,
  from 0 to ``ceil(R C / 16) - 1`` (2,366 words in the default geometry). It corrects one flipped bit in
  the bytes it delivers and writes nothing back.

The reads of one block happen in this order: the corrector's reads pass by pass and codeword by
codeword, where the write-back of one codeword lands before the next codeword reads, and then the
output's reads. Pass 1 makes no reads, because the ingest applies its fixes before it writes.

Counts and flag
~~~~~~~~~~~~~~~

The record counts the reads made for the block. ``memory_corrected`` counts the corrected reads and
``memory_uncorrectable`` the uncorrectable reads, of the corrector and the output together. The flag
``memory_error`` is set when ``memory_uncorrectable`` is not zero. Reads are counted, not words, so one
flip can count several times: in corrected mode a corrected word is scrubbed and counts once, while a
poisoned word counts at every later read. In raw mode nothing is scrubbed or poisoned, and every read of
a flipped word counts. These two counts and the flag are therefore the exception to the rule that raw
mode reports the same counts as corrected mode (section Bitmaps and counts). A dropped block has zero
counts.

The two counters COUNT_MEMORY_CORRECTED and COUNT_MEMORY_UNCORRECTABLE add the block's two counts in
the cycle after the output is done with the block: after its record's response is accepted, or in the
cycle it discards the block for a full ring. A discarded block is not read by the output, so only its
corrector reads count there. The interrupt causes MEMORY_CORRECTED and MEMORY_UNCORRECTABLE are raised
when a nonzero count is added.

What a double flip leaves
~~~~~~~~~~~~~~~~~~~~~~~~~

A flip of two data bits leaves wrong data that the Reed-Solomon decode never sees. The row and column
syndromes were computed from the bytes as received, so the bytes of the word may be delivered wrong in rows
and columns that the record reports good. The ``memory_error`` flag is what reports such a block, and the
rule of section Delivered bytes is stated only for blocks without it. The syndrome invariants (section
Syndrome invariants) hold for the buffer as the code corrects it, except in a block whose buffer holds,
after the ingest writes and before the decode starts, a word with two flipped bits of which at least one is
a data bit. Such a word breaks them whether or not it is read. A flip of two check bits leaves the data
intact, so every byte is delivered right although the reads count as uncorrectable. A flip of one data bit
and one check bit changes only the byte that holds the data bit.

Test flips
~~~~~~~~~~

The INJECT register is part of the shadow configuration. It is applied by COMMIT and captured by every
block at its first beat, like CTRL. When ENABLE is set, the ingest inverts bits BIT_A and BIT_B of word
WORD of the stored word, after it has computed the check bits, in the one write that it makes of that
word for the block. Equal positions flip one bit. A position of 137 or more flips nothing. A word that
the ingest never writes is not flipped, so the injection names a word of a missing row or of a row
skipped by framing in vain. After reset INJECT is zero.

Output
------

Every block that leaves a record is written into the descriptor ring of its stream. The output serves
blocks one at a time, in the order in which they arrived, whether they were decoded or dropped. The records
of a stream therefore appear in arrival order, and a block's record is never visible before its data.

Rings and slots
~~~~~~~~~~~~~~~

Each stream has its own ring of ``slots`` slots, ``stride`` bytes apart, starting at ``base``. Slot ``k``
starts at ``base + k * stride``. You set the three fields in the configuration, and the commit refuses
a base or stride that is not a multiple of 256 and a stride smaller than the record offset plus 128.

A slot holds the block's data area at offset 0 and its record at the record offset:

.. list-table::
   :header-rows: 1

   * - Area
     - Offset
     - Length in bytes (default geometry)
     - Contents
   * - Data, corrected mode
     - 0
     - ``(ROWS - COL_PARITY) * (COLS - ROW_PARITY)`` (33,024)
     - Byte ``c`` of data row ``r`` at offset ``r * (COLS - ROW_PARITY) + c``
   * - Data, raw mode
     - 0
     - ``ROWS * COLS`` (37,856)
     - Byte ``c`` of row ``r`` as received, at offset ``r * COLS + c``
   * - Record
     - ``ceil(ROWS * COLS / 256) * 256`` (37,888)
     - 128
     - See the record layout below

In corrected mode the parity columns and parity rows are left out, so only the 192 by 172 data bytes are
written. The record offset does not depend on the mode, so a raw block fits any slot that the commit
accepts. Bytes of the slot outside these two areas are never written. A slot of the default geometry
needs 38,016 bytes (MIN_SLOT_STRIDE), and because a stride must also be a multiple of 256, the smallest
stride that a commit accepts is 38,144 bytes.

Indices
~~~~~~~

Each stream has a producer index and a consumer index, both counting slots from 0 to ``slots - 1``. The
producer index names the slot that the next block will use. It advances by one, wrapping to 0 after
``slots - 1``, when the response to a block's record returns, so once you see the new producer index the
block's data and record are in memory. You write the consumer index to say which slot you will read
next, which frees every slot before it.

The ring is full when ``(producer + 1) mod slots`` equals the consumer index, so a ring holds at most
``slots - 1`` unread blocks. A ring of one slot is always full. When a block reaches the output and its
ring is full, the block is discarded. It is counted (``discarded_ring_full``), it leaves no record, its
buffer is released and the producer index does not move. The check is made once per block, when the
block reaches the output, with the consumer index as it stands in that cycle.

The block reaches the output three cycles after the later of two cycles: the cycle in which the block is
ready, and the cycle in which the output has finished the block before it. A decoded block is ready at its
decode-complete (``T + L``), a block dropped at its first beat in the cycle after that beat, and a block
dropped at its ``tlast`` for ``ENGINE_BUSY`` at ``T + D0``. The output has finished a block in the cycle in
which the write response to its record is accepted, or in the cycle of its own check if it was discarded.
The first block after reset waits only for its own ready cycle. The output takes the block from the queue
in the cycle before the check. In that cycle it ends a pending ring change that the block carries and
switches to the block's ring if the stream's ring differs (section Ring change), so the check is made on
the block's ring. A CONSUMER write reaches the output in the cycle after its access phase (section Rings),
so it is seen by a check at least two cycles after that access phase, and a write whose access phase is the
cycle just before the check is not.

Blocks can become ready out of arrival order, because ``L`` depends on the pass count and the two engines
complete independently. A four-pass block that ends after a twelve-pass block, for example, is ready
first. Up to three blocks that hold a buffer can become ready in one cycle: a decode-complete on each
engine and a block dropped for ``ENGINE_BUSY`` that reaches ``T + D0``. In the rule above, the block
before a block is the one that arrived before it, whatever their ready cycles. A block that is ready
before an older block therefore waits, and keeps its buffer, until the output has finished the older
block. Its decode time stays ``T + L``. Its first buffer read comes only after the older block's record
response, so its drain time and its producer index follow those of the older block. Counted from its
decode-complete, its drain therefore takes the rest of the older block's decode and the older block's
whole drain on top of its own, while the drain time of section Write order, counted from its first buffer
read, is unchanged.

A consumer write is ignored if its value is ``slots`` or more, and while the stream's ``RING_SWITCH`` bit
is set.

Write order
~~~~~~~~~~~

For a decoded block the output reads the block buffer and writes the data area in ascending addresses.
When the response to every data burst has returned, it writes the record. When the record's response has
returned, it advances the producer index and releases the buffer. Then it takes the next block. A dropped
block has no data, so its record is written at once.

The record's drain time is the timebase value in the cycle in which the last data response is accepted.
A decoded block of the default build at 128 bits takes at most 5,243 cycles from its first buffer read to
its record's response in corrected mode, and at most 5,919 cycles in raw mode, while AW and W are each
ready in at least one of every two consecutive cycles and every response is accepted at most 256 cycles
after the last beat of its burst.

A released buffer is cleared for 256 cycles, as after reset. A block's first beat can take it from the
258th cycle after the cycle in which the record's response is accepted.

Bursts
~~~~~~

The write master follows these rules:

* Every burst is ``INCR`` with ID 0 and the full bus width as its size.
* A burst has at most 16 beats and never crosses a 4 KB boundary. The data area is cut into bursts of 16
  beats, shortened where a boundary or the end of the area falls. The record is one burst of
  ``128 / (AXI_DATA_WIDTH / 8)`` beats.
* At most eight bursts are outstanding, counted from the cycle their address is presented through the
  cycle in which their response is accepted.
* The beats of a burst are presented only after its address has been accepted, so W never leads AW.
* Every strobe is set, except in the last beat of a data area whose length is not a multiple of the beat
  width. There only the bytes of the data area are enabled.
* ``aw_valid`` and ``w_valid`` stay high, and their payloads stay unchanged, until accepted.
* ``b_ready`` is high in every cycle outside reset. Responses must return in order, as AXI requires for
  one ID.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``id``
     - 0
   * - ``burst``
     - ``INCR`` (1)
   * - ``size``
     - ``log2(AXI_DATA_WIDTH / 8)``
   * - ``cache``
     - 0011 (normal, non-cacheable, bufferable)
   * - ``lock``, ``prot``, ``qos``
     - 0

Error responses
~~~~~~~~~~~~~~~

A response other than ``OKAY`` does not stop the block. If it answers a data burst, the record's write
error flag is set. Every such response, to data or to a record, raises the write error event once, which
is counted and can raise an interrupt. After an error on the record's own write the producer index still
advances, so you must check the event to know that a record may be damaged.

Record layout
~~~~~~~~~~~~~

The record is 128 bytes. Fields wider than a byte are little-endian. Bit ``i`` of a bitmap is row or
column ``i``, held in byte ``i / 8`` of the field at bit ``i mod 8``. Bitmap bits at and above ``ROWS``
or ``COLS`` are zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Contents
   * - 0 to 7
     - ``header``
     - The block's header as received
   * - 8 to 15
     - ``arrival_time``
     - Timebase value in the cycle of the first beat
   * - 16 to 23
     - ``decode_time``
     - Timebase value at decode-complete (``T + L``)
   * - 24 to 31
     - ``drain_time``
     - Timebase value when the last data response was accepted
   * - 32 to 63
     - ``row_failed``
     - Bitmap of failed rows
   * - 64 to 95
     - ``col_failed``
     - Bitmap of failed columns
   * - 96 to 97
     - ``rows_first_pass_errors``
     - Count, 16 bits
   * - 98 to 99
     - ``rows_uncorrectable``
     - Count, 16 bits
   * - 100 to 101
     - ``cols_uncorrectable``
     - Count, 16 bits
   * - 102 to 103
     - ``symbols_corrected``
     - Count, 16 bits
   * - 104 to 105
     - ``erasures_used``
     - Count, 16 bits
   * - 106
     - ``passes``
     - Pass count captured at the first beat, 1 to 12
   * - 107
     - ``mode``
     - Bit 0 is raw mode, the other bits are zero
   * - 108 to 109
     - ``flags``
     - See the next table
   * - 110
     - ``stream``
     - Stream tag
   * - 111
     - ``rows_received``
     - Rows opened before ``tlast``, that is ``min(rA + 1, ROWS)``, where ``rA`` is the row opened by the
       last accepted mark before ``tlast`` (section Framing), also when that row lies past the last row
   * - 112 to 113
     - ``memory_corrected``
     - Buffer reads that corrected a flipped bit, 16 bits (section Memory protection)
   * - 114 to 115
     - ``memory_uncorrectable``
     - Buffer reads that found an uncorrectable word, 16 bits
   * - 116 to 119
     - ``policy``
     - The policy word captured at the first beat, in the layout of POLICY
   * - 120 to 123
     - ``confidence``
     - The CONFIDENCE value captured at the first beat, in the layout of the register
   * - 124 to 127
     - reserved
     - Zero

.. list-table::
   :header-rows: 1

   * - Flag bits
     - Name
     - Set when
   * - 0
     - ``dropped``
     - The block was dropped and has no data
   * - 3 to 1
     - ``drop_reason``
     - 1 ``NO_BUFFER``, 2 ``NO_BANK``, 3 ``ENGINE_BUSY``, 0 for a decoded block
   * - 4
     - ``lost_rows``
     - The block had lost or missing rows
   * - 5
     - ``over_length``
     - The block had more than ``ROWS * COLS`` beats
   * - 6
     - ``write_error``
     - A data burst of this block got a response other than ``OKAY``
   * - 7
     - ``multi_header``
     - The block had more than one header candidate
   * - 8
     - ``ring_switch``
     - This is the first record written into a new ring
   * - 9
     - ``memory_error``
     - ``memory_uncorrectable`` is not zero
   * - 15 to 10
     - reserved
     - Zero

Dropped blocks
~~~~~~~~~~~~~~

A block dropped for want of a buffer or a syndrome bank, or dropped at its ``tlast`` because no engine
could take it, gets a drop record and no data. The record takes a slot like any other, so the ring-full rule
and the producer index apply to it. It holds the header, the arrival time, the stream, the pass count, the
mode, the policy and confidence words and the flags ``dropped``, ``drop_reason``, ``multi_header`` and
``ring_switch``. Every other field, including the decode and drain times, is zero.

Blocks wait for the output in one queue of 16 entries. A block that holds a buffer always finds room,
because there are only four buffers. A drop record is refused when twelve drop records are already
waiting. The record of a block dropped for ``ENGINE_BUSY`` is not counted among them, because that block
holds a buffer. A waiting record counts until its own response has returned, and a drop that arrives in
the same cycle as one leaves is still refused. A refused drop is counted (``dropped_queue_full``) and
leaves no record. It is also counted under its drop reason, like every drop.

Ring change
~~~~~~~~~~~

Each block captures its stream's ring fields at its first beat. A committed change of a ring therefore
takes effect when the output reaches the first block that captured the new fields, and blocks that
arrived earlier are still written into the old ring. At that block the stream's producer and consumer
indices restart at 0, the old ring's final producer index is kept in the stream's old producer register,
and the stream's ``RING_SWITCH`` bit is set. The block's record, if the new ring has room for it, carries
the ``ring_switch`` flag. A change of any of the three fields counts as a change.

While ``RING_SWITCH`` is set, consumer writes for the stream are ignored. You clear the bit by writing one
to it, after you have read what you need from the old ring. If a switch and a clear meet in the same
cycle, the bit stays set. If a switch and a consumer write meet, the consumer index restarts at 0.

After reset every ring is unconfigured. The first block of a stream adopts the ring it captured, and its
indices start at 0, without setting ``RING_SWITCH`` and without the record flag.

Only one ring change per stream is on its way to the output at a time. A commit that changes any of
the stream's ring fields to a ring with at least one slot makes a ring change pending for the stream,
and the stream's ``RING_PENDING`` bit is set. Only a block that gets a record carries and captures a
pending change. Every block of the stream that gets a record while the change is pending carries it,
whether it is admitted or dropped at its first beat for want of a buffer or a syndrome bank, and the
first such block captures the change. A drop record moves the output to its ring like any other record,
which is why it carries the change too. A block whose drop record is refused because the queue is full
gets no record, so it captures nothing. The change then stays uncaptured and ``RING_PENDING`` stays
one.

The change ends, and ``RING_PENDING`` clears, in the cycle in which the output takes from the queue the
first block that carries it, the cycle before that block's ring-full check and writes (section Indices).
If that block's ring differs from the ring the stream has at the output, the output adopts it or
switches to it as described above. If it is the same ring, nothing else happens. You can rely on the
order only: the bit reads one after the first beat of the capturing block and zero once that block's
record has landed. Note that the first ring a stream is given after reset is a ring change like any
other, so it stays pending until the output takes the stream's first block.

A commit that changes the stream's ring is refused while ``RING_SWITCH`` is set or while a queued
block has captured the pending change. Until a block has captured it, you can change the ring again,
and the new fields replace the pending change. A commit that changes the ring to one without slots
makes no change pending and ends a change that is pending, because no block of the stream reaches the
output while it has no slots. Every switch therefore raises its own interrupt, and ``OLD_PRODUCER``
always holds the final index of the ring the stream used just before the switch. A stream without
traffic can always be given a new ring once no queued block has captured its change.

Reset
~~~~~

A reset empties the queue, forgets every ring and clears the indices, the old producer registers and the
``RING_SWITCH`` and ``RING_PENDING`` bits. Bursts in flight are abandoned, so the memory interconnect must
be reset with the block. While in reset, ``aw_valid``, ``w_valid`` and ``b_ready`` are low.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Raised once per
   * - ``dropped_queue_full``
     - Drop record refused for want of queue room
   * - ``discarded_ring_full``
     - Block discarded because its ring was full
   * - ``write_error``
     - Response other than ``OKAY``

Registers
---------

The decoder is controlled through an APB4 slave with a 12-bit byte address and 32-bit data. The
register map is published for software as the C header ``sw/dnd_regs.h``. The header and the map
used by the RTL are both generated from the description ``sw/dnd_regs.yaml`` by
``scripts/gen_regs.py``, so you must edit the description and rerun the generator rather than edit
either output. For every register the header defines ``DND_<REGISTER>_OFFSET``, for every field
``DND_<REGISTER>_<FIELD>_SHIFT`` and ``DND_<REGISTER>_<FIELD>_MASK`` (the mask is in place), and
``DND_<REGISTER>_RESET`` where the reset value does not depend on the build. Registers with one
copy per stream or per count take the index as an argument, for example
``DND_RING_SLOTS_OFFSET(stream)`` and ``DND_STAT_TOTAL_OFFSET(stream, count)``.

Bus protocol
~~~~~~~~~~~~

Every transfer completes with zero wait states. PREADY is low while the decoder is in reset and in
the first cycle after reset is released, and high from then on. Start no transfer while the decoder
is in reset. A transfer whose setup phase is the first cycle after reset completes with zero wait
states.

- Read data and the error response are taken in the setup phase. A read returns the value the
  register held in the setup cycle.
- A write takes effect at the end of the access phase.
- PSLVERR is asserted in the access phase of a read or write of an unmapped word and of a write to
  a read-only register. A read of an unmapped word returns zero, and a failed write changes
  nothing.
- An address that is not a multiple of four is treated as an unmapped word.
- Bits outside a register's fields read zero, and writes to them have no effect.
- PSTRB and PPROT are ignored. Every write is a full-word write.
- Registers that belong to a stream are mapped only for streams below the build's stream count.
  The words of the other streams are unmapped.

The access types are used as follows.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - Last value written
     - Stores the value
   * - RO
     - Current value
     - Refused with PSLVERR
   * - W1C
     - Current status
     - Each one clears its bit, zeros have no effect
   * - W1S
     - Request pending
     - A one sets the request, zeros have no effect

Register map
~~~~~~~~~~~~

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - CTRL
     - RW
     - 0x40
     - Enable, mode and pass count.
   * - 0x004
     - POLICY
     - RW
     - 0xAAAAA9
     - Erasure policy of each pass.
   * - 0x008
     - COMMIT
     - W1S
     - 0x0
     - Commit request. Reads one while a commit is pending.
   * - 0x00C
     - COMMIT_STATUS
     - RO
     - 0x0
     - Reasons of the last refused commit, cleared when a commit takes effect.
   * - 0x010
     - ACTIVE_CTRL
     - RO
     - 0x40
     - Active copy of CTRL.
   * - 0x014
     - ACTIVE_POLICY
     - RO
     - 0xAAAAA9
     - Active copy of POLICY.
   * - 0x018
     - LATENCY
     - RO
     - build
     - Cycles from the last byte of a block to its decode-complete, for the active pass count.
   * - 0x01C
     - CONFIDENCE
     - RW
     - build
     - Erasure candidates by confidence, and the limits of the WEIGHTED policy.
   * - 0x020
     - INT_STATUS
     - W1C
     - 0x0
     - Interrupt causes.
   * - 0x024
     - INT_ENABLE
     - RW
     - 0x0
     - Interrupt enables, one per cause.
   * - 0x028
     - INJECT
     - RW
     - 0x0
     - Flip of one or two bits of a stored buffer word, for tests.
   * - 0x02C
     - ACTIVE_CONFIDENCE
     - RO
     - build
     - Active copy of CONFIDENCE.
   * - 0x030
     - TIME_LO
     - RO
     - 0x0
     - Timebase bits 31 to 0. A read latches bits 63 to 32 for TIME_HI.
   * - 0x034
     - TIME_HI
     - RO
     - 0x0
     - Timebase bits 63 to 32 as latched by the last TIME_LO read.
   * - 0x038
     - TIME_LOAD_LO
     - RW
     - 0x0
     - Value loaded by the sync pulse, bits 31 to 0.
   * - 0x03C
     - TIME_LOAD_HI
     - RW
     - 0x0
     - Value loaded by the sync pulse, bits 63 to 32.
   * - 0x040 + 0x4 x count
     - THRESHOLD
     - RW
     - 0xFFFFF
     - Window sum threshold of one count, indexed by the ``STAT_`` constants.
   * - 0x060
     - BUILD_GEOMETRY
     - RO
     - build
     - Block geometry.
   * - 0x064
     - BUILD_CODE
     - RO
     - build
     - Parity counts and Chien search lanes.
   * - 0x068
     - BUILD_PORTS
     - RO
     - build
     - Stream count, decode engine count and AXI data width.
   * - 0x06C
     - RECORD_OFFSET
     - RO
     - build
     - Byte offset of the status record in a ring slot.
   * - 0x070
     - MIN_SLOT_STRIDE
     - RO
     - build
     - Record offset plus 128. A commit accepts a stride of at least this value that is a multiple of 256.
   * - 0x080
     - COUNT_DISCARDED_DISABLED
     - RO
     - 0x0
     - Blocks discarded because the decoder was disabled at their first beat.
   * - 0x084
     - COUNT_DROPPED_NO_HEADER
     - RO
     - 0x0
     - Blocks dropped without a header.
   * - 0x088
     - COUNT_DROPPED_BAD_STREAM
     - RO
     - 0x0
     - Blocks dropped for an invalid stream tag (out of range, or a ring without slots).
   * - 0x08C
     - COUNT_DROPPED_NO_BUFFER
     - RO
     - 0x0
     - Blocks dropped because no buffer was free.
   * - 0x090
     - COUNT_DROPPED_NO_BANK
     - RO
     - 0x0
     - Blocks dropped because no syndrome bank was free.
   * - 0x094
     - COUNT_DROPPED_ENGINE_BUSY
     - RO
     - 0x0
     - Blocks dropped because no decode engine could take them.
   * - 0x098
     - COUNT_STALE_HEADER
     - RO
     - 0x0
     - Headers discarded as stale.
   * - 0x09C
     - COUNT_OVER_LENGTH
     - RO
     - 0x0
     - Blocks with more than ROWS * COLS beats.
   * - 0x0A0
     - COUNT_DROPPED_QUEUE_FULL
     - RO
     - 0x0
     - Drops that found the DMA queue full.
   * - 0x0A4
     - COUNT_DISCARDED_RING_FULL
     - RO
     - 0x0
     - Blocks discarded because their ring was full.
   * - 0x0A8
     - COUNT_WRITE_ERROR
     - RO
     - 0x0
     - AXI write error responses.
   * - 0x0AC
     - COUNT_MEMORY_CORRECTED
     - RO
     - 0x0
     - Buffer reads that corrected a flipped bit, summed over blocks.
   * - 0x0B0
     - COUNT_MEMORY_UNCORRECTABLE
     - RO
     - 0x0
     - Buffer reads that found an uncorrectable word, summed over blocks.
   * - 0x100 + 0x20 x stream
     - RING_BASE_LO
     - RW
     - 0x0
     - Ring base address, bits 31 to 0.
   * - 0x104 + 0x20 x stream
     - RING_BASE_HI
     - RW
     - 0x0
     - Ring base address, bits 63 to 32.
   * - 0x108 + 0x20 x stream
     - RING_SLOTS
     - RW
     - 0x0
     - Slots in the ring. Zero leaves the stream without a ring.
   * - 0x10C + 0x20 x stream
     - RING_STRIDE
     - RW
     - 0x0
     - Bytes from one slot to the next.
   * - 0x110 + 0x20 x stream
     - CONSUMER
     - RW
     - 0x0
     - Consumer index. Reads the DMA's consumer index. A write is ignored while RING_SWITCH is set.
   * - 0x114 + 0x20 x stream
     - PRODUCER
     - RO
     - 0x0
     - Producer index, advanced when a record has been written.
   * - 0x118 + 0x20 x stream
     - OLD_PRODUCER
     - RO
     - 0x0
     - Final producer index of the ring before the last switch.
   * - 0x11C + 0x20 x stream
     - RING_STATUS
     - W1C
     - 0x0
     - Ring switch and ring change status. A write of one clears SWITCH only.
   * - 0x200 + 0x40 x stream + 0x4 x count
     - STAT_TOTAL
     - RO
     - 0x0
     - Running total of one count over decoded blocks.
   * - 0x214 + 0x40 x stream + 0x4 x count
     - STAT_WINDOW
     - RO
     - 0x0
     - Sum of one count over the last eight decoded blocks.
   * - 0x228 + 0x40 x stream
     - STAT_FILL
     - RO
     - 0x0
     - Decoded blocks in the window.
   * - 0x22C + 0x40 x stream
     - STAT_CROSSED
     - W1C
     - 0x0
     - Counts whose window sum rose above its threshold.

.. list-table:: Fields
   :header-rows: 1

   * - Register
     - Field
     - Bits
     - Reset
     - Description
   * - CTRL
     - ENABLE
     - 0
     - 0x0
     - Accept blocks
   * - CTRL
     - RAW_MODE
     - 1
     - 0x0
     - Deliver the received block uncorrected
   * - CTRL
     - PASSES
     - 7:4
     - 0x4
     - Decoding passes (1 to 12 with two engines and 1 to 6 with one)
   * - POLICY
     - PASS1
     - 1:0
     - 0x1
     - First row pass (NONE, FLAGS or WEIGHTED)
   * - POLICY
     - PASS2
     - 3:2
     - 0x2
     - First column pass (NONE, FAILED or WEIGHTED)
   * - POLICY
     - PASS3
     - 5:4
     - 0x2
     - Second row pass
   * - POLICY
     - PASS4
     - 7:6
     - 0x2
     - Second column pass (NONE, FAILED or WEIGHTED)
   * - POLICY
     - PASS5
     - 9:8
     - 0x2
     - Third row pass
   * - POLICY
     - PASS6
     - 11:10
     - 0x2
     - Third column pass (NONE, FAILED or WEIGHTED)
   * - POLICY
     - PASS7
     - 13:12
     - 0x2
     - Fourth row pass
   * - POLICY
     - PASS8
     - 15:14
     - 0x2
     - Fourth column pass (NONE, FAILED or WEIGHTED)
   * - POLICY
     - PASS9
     - 17:16
     - 0x2
     - Fifth row pass
   * - POLICY
     - PASS10
     - 19:18
     - 0x2
     - Fifth column pass (NONE, FAILED or WEIGHTED)
   * - POLICY
     - PASS11
     - 21:20
     - 0x2
     - Sixth row pass
   * - POLICY
     - PASS12
     - 23:22
     - 0x2
     - Sixth column pass (NONE, FAILED or WEIGHTED)
   * - COMMIT
     - REQUEST
     - 0
     - 0x0
     - Write one to commit the shadow registers
   * - COMMIT_STATUS
     - PASSES
     - 0
     - 0x0
     - Pass count not 1 to 12 (1 to 6 with one engine)
   * - COMMIT_STATUS
     - POLICY
     - 1
     - 0x0
     - Policy not legal for its pass
   * - COMMIT_STATUS
     - CONFIDENCE
     - 2
     - 0x0
     - Cutoff above 8 or a limit above the build's parity count
   * - COMMIT_STATUS
     - RING_LAYOUT
     - 15:8
     - 0x0
     - Streams with a bad base or stride
   * - COMMIT_STATUS
     - RING_SWITCH
     - 23:16
     - 0x0
     - Streams whose ring changed while RING_SWITCH was set or after a block captured the pending ring change
   * - ACTIVE_CTRL
     - ENABLE
     - 0
     - 0x0
     - Accept blocks
   * - ACTIVE_CTRL
     - RAW_MODE
     - 1
     - 0x0
     - Deliver the received block uncorrected
   * - ACTIVE_CTRL
     - PASSES
     - 7:4
     - 0x4
     - Decoding passes
   * - ACTIVE_POLICY
     - PASS1
     - 1:0
     - 0x1
     - First row pass
   * - ACTIVE_POLICY
     - PASS2
     - 3:2
     - 0x2
     - First column pass
   * - ACTIVE_POLICY
     - PASS3
     - 5:4
     - 0x2
     - Second row pass
   * - ACTIVE_POLICY
     - PASS4
     - 7:6
     - 0x2
     - Second column pass
   * - ACTIVE_POLICY
     - PASS5
     - 9:8
     - 0x2
     - Third row pass
   * - ACTIVE_POLICY
     - PASS6
     - 11:10
     - 0x2
     - Third column pass
   * - ACTIVE_POLICY
     - PASS7
     - 13:12
     - 0x2
     - Fourth row pass
   * - ACTIVE_POLICY
     - PASS8
     - 15:14
     - 0x2
     - Fourth column pass
   * - ACTIVE_POLICY
     - PASS9
     - 17:16
     - 0x2
     - Fifth row pass
   * - ACTIVE_POLICY
     - PASS10
     - 19:18
     - 0x2
     - Fifth column pass
   * - ACTIVE_POLICY
     - PASS11
     - 21:20
     - 0x2
     - Sixth row pass
   * - ACTIVE_POLICY
     - PASS12
     - 23:22
     - 0x2
     - Sixth column pass
   * - CONFIDENCE
     - CUTOFF
     - 3:0
     - 0x0
     - Highest rank of a candidate (0 to 8)
   * - CONFIDENCE
     - ROW_LIMIT
     - 12:8
     - build
     - Erasures of a WEIGHTED row pass (0 to ROW_PARITY)
   * - CONFIDENCE
     - COL_LIMIT
     - 20:16
     - build
     - Erasures of a WEIGHTED column pass (0 to COL_PARITY)
   * - INT_STATUS
     - COMMIT_DONE
     - 0
     - 0x0
     - A commit took effect
   * - INT_STATUS
     - COMMIT_ERROR
     - 1
     - 0x0
     - A commit was refused
   * - INT_STATUS
     - PRODUCER
     - 2
     - 0x0
     - A producer index changed
   * - INT_STATUS
     - RING_SWITCH
     - 3
     - 0x0
     - A stream switched to its new ring
   * - INT_STATUS
     - THRESHOLD
     - 4
     - 0x0
     - A window sum rose above its threshold
   * - INT_STATUS
     - WRITE_ERROR
     - 5
     - 0x0
     - An AXI write returned an error
   * - INT_STATUS
     - DROP
     - 6
     - 0x0
     - A block was dropped or discarded
   * - INT_STATUS
     - MEMORY_CORRECTED
     - 7
     - 0x0
     - A nonzero count was added to COUNT_MEMORY_CORRECTED
   * - INT_STATUS
     - MEMORY_UNCORRECTABLE
     - 8
     - 0x0
     - A nonzero count was added to COUNT_MEMORY_UNCORRECTABLE
   * - INT_ENABLE
     - COMMIT_DONE
     - 0
     - 0x0
     - A commit took effect
   * - INT_ENABLE
     - COMMIT_ERROR
     - 1
     - 0x0
     - A commit was refused
   * - INT_ENABLE
     - PRODUCER
     - 2
     - 0x0
     - A producer index changed
   * - INT_ENABLE
     - RING_SWITCH
     - 3
     - 0x0
     - A stream switched to its new ring
   * - INT_ENABLE
     - THRESHOLD
     - 4
     - 0x0
     - A window sum rose above its threshold
   * - INT_ENABLE
     - WRITE_ERROR
     - 5
     - 0x0
     - An AXI write returned an error
   * - INT_ENABLE
     - DROP
     - 6
     - 0x0
     - A block was dropped or discarded
   * - INT_ENABLE
     - MEMORY_CORRECTED
     - 7
     - 0x0
     - A nonzero count was added to COUNT_MEMORY_CORRECTED
   * - INT_ENABLE
     - MEMORY_UNCORRECTABLE
     - 8
     - 0x0
     - A nonzero count was added to COUNT_MEMORY_UNCORRECTABLE
   * - INJECT
     - ENABLE
     - 0
     - 0x0
     - Flip the bits when the ingest writes the word
   * - INJECT
     - WORD
     - 15:4
     - 0x0
     - Buffer word
   * - INJECT
     - BIT_A
     - 23:16
     - 0x0
     - First stored bit (0 to 136)
   * - INJECT
     - BIT_B
     - 31:24
     - 0x0
     - Second stored bit (equal to BIT_A for one flip)
   * - ACTIVE_CONFIDENCE
     - CUTOFF
     - 3:0
     - 0x0
     - Highest rank of a candidate (0 to 8)
   * - ACTIVE_CONFIDENCE
     - ROW_LIMIT
     - 12:8
     - build
     - Erasures of a WEIGHTED row pass (0 to ROW_PARITY)
   * - ACTIVE_CONFIDENCE
     - COL_LIMIT
     - 20:16
     - build
     - Erasures of a WEIGHTED column pass (0 to COL_PARITY)
   * - THRESHOLD
     - VALUE
     - 19:0
     - 0xFFFFF
     - Threshold
   * - BUILD_GEOMETRY
     - ROWS
     - 8:0
     - build
     - Rows
   * - BUILD_GEOMETRY
     - COLS
     - 24:16
     - build
     - Columns
   * - BUILD_CODE
     - ROW_PARITY
     - 4:0
     - build
     - Parity bytes per row
   * - BUILD_CODE
     - COL_PARITY
     - 12:8
     - build
     - Parity bytes per column
   * - BUILD_CODE
     - CHIEN_LANES
     - 20:16
     - build
     - Positions tested per cycle
   * - BUILD_PORTS
     - STREAMS
     - 3:0
     - build
     - Streams
   * - BUILD_PORTS
     - ENGINES
     - 9:8
     - build
     - Decode engines
   * - BUILD_PORTS
     - AXI_DATA_WIDTH
     - 25:16
     - build
     - AXI data bits
   * - RING_SLOTS
     - COUNT
     - 15:0
     - 0x0
     - Slots
   * - CONSUMER
     - INDEX
     - 15:0
     - 0x0
     - Next slot software will read
   * - PRODUCER
     - INDEX
     - 15:0
     - 0x0
     - Next slot the decoder will write
   * - OLD_PRODUCER
     - INDEX
     - 15:0
     - 0x0
     - Producer index
   * - RING_STATUS
     - SWITCH
     - 0
     - 0x0
     - The stream has moved to its new ring
   * - RING_STATUS
     - PENDING
     - 1
     - 0x0
     - A committed ring change has not yet reached the output (read only)
   * - STAT_WINDOW
     - VALUE
     - 19:0
     - 0x0
     - Window sum
   * - STAT_FILL
     - BLOCKS
     - 3:0
     - 0x0
     - 0 to 8
   * - STAT_CROSSED
     - COUNTS
     - 4:0
     - 0x0
     - One bit per count, indexed by the ``STAT_`` constants


The count index used by THRESHOLD, STAT_TOTAL, STAT_WINDOW and STAT_CROSSED follows the order of
the counts in the status record.

.. list-table:: Count index
   :header-rows: 1

   * - Index
     - Count
   * - 0
     - Rows with errors in the first pass
   * - 1
     - Rows left uncorrectable
   * - 2
     - Columns left uncorrectable
   * - 3
     - Symbols corrected
   * - 4
     - Erasures used

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

The configuration is held twice. CTRL, POLICY, CONFIDENCE, THRESHOLD, INJECT and the ring registers RING_BASE_LO,
RING_BASE_HI, RING_SLOTS and RING_STRIDE are the shadow copy, which you can write at any time
without effect on the decoder. The active copy drives the decoder, and every block captures it at
its first beat. ACTIVE_CTRL, ACTIVE_POLICY and ACTIVE_CONFIDENCE show the active copy of CTRL, POLICY and
CONFIDENCE.

To apply the shadow copy, write one to COMMIT. The commit takes effect at the end of the first
cycle, counted from the access phase of that write, that is either free of an open block or is the
``tlast`` cycle of the open block (a block boundary). A block is open from its first beat up to and
including its ``tlast`` beat. The block that starts in the next cycle runs under the new
configuration, even when it follows the ``tlast`` with no idle cycle. Every earlier block keeps the
configuration it captured at its first beat for its whole life, so a commit never changes a block in
flight. If no block is open during the access phase, the new configuration is active in the next
cycle, and a commit written in a block's ``tlast`` cycle applies to the next block. Blocks sent back
to back do not hold a commit off. COMMIT reads one until the commit has taken effect or has been
refused. A second request while one is pending is merged with it.

Note that the commit is checked and copied in the cycle it takes effect. A write to a shadow
register while a commit is pending is included if its access phase comes before that cycle. The
commit never takes effect in the cycle directly after the access phase of a shadow write, because
the check needs that cycle. It waits one more cycle instead, or for the block's ``tlast`` if that
cycle lies inside a block. To be sure which values are committed, wait until COMMIT reads zero before
you write the shadow registers again.

The commit is refused when any of the following holds. A refused commit leaves the active copy and
the shadow copy unchanged, sets the COMMIT_ERROR interrupt cause and records the reasons in
COMMIT_STATUS. A commit that takes effect sets COMMIT_DONE and clears COMMIT_STATUS.

.. list-table:: Commit checks
   :header-rows: 1

   * - Check
     - COMMIT_STATUS bit
   * - PASSES is 0 or above 12, or above 6 in a build with one engine
     - PASSES
   * - A policy is not legal for its pass (pass 1 takes NONE, FLAGS or WEIGHTED, the even passes take
       NONE, FAILED or WEIGHTED, and the odd passes from 3 on take any of the four). All twelve policies
       are checked, whatever the pass count and the number of engines.
     - POLICY
   * - CUTOFF is above 8, ROW_LIMIT is above ``ROW_PARITY`` or COL_LIMIT is above ``COL_PARITY``
     - CONFIDENCE
   * - A stream with a nonzero slot count has a base or a stride that is not a multiple of 256, or a
       stride below MIN_SLOT_STRIDE
     - RING_LAYOUT, one bit per stream
   * - A stream whose RING_SWITCH status is set, or whose pending ring change has been captured by a
       block, would change its base, slot count or stride
     - RING_SWITCH, one bit per stream

After reset both copies hold the reset configuration: decoder disabled, four passes, pass 1 with
FLAGS and every later pass with FAILED, cutoff 0 with both limits at the build's parity counts, raw mode
off, every ring zero (no slots) and every threshold all ones. LATENCY reads the decode latency L for the pass count of the active copy (section Latency).
A refused pass count never reaches the active copy, so LATENCY and the record's pass count always
belong to a count from 1 to 12, or 1 to 6 with one engine.

Rings
~~~~~

The ring indices are kept by the output DMA, and the registers show them live. A write to CONSUMER
is passed to the DMA in the cycle after the access phase (consumer_write_o and consumer_data_o).
The DMA ignores it while the stream's RING_SWITCH status is set. RING_STATUS.SWITCH shows the
DMA's ring switch status, and writing one to it clears the status in the cycle after the access
phase (switch_clear_o). RING_STATUS.PENDING shows the stream's RING_PENDING status. It is read
only, and it is cleared when the DMA serves a block that carries the change (ring_reached_o). A
clear of RING_SWITCH has no effect on it. OLD_PRODUCER holds the final producer index of the ring
the stream used before its last switch.

Interrupts
~~~~~~~~~~

The interrupt output irq_o is high while any bit of INT_STATUS is set together with its bit in
INT_ENABLE. Each cause sets its status bit in the cycle after the event. A cause that occurs in the
access phase of a write that clears its bit leaves the bit set.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - COMMIT_DONE
     - A commit took effect
   * - 1
     - COMMIT_ERROR
     - A commit was refused
   * - 2
     - PRODUCER
     - The producer index of any stream changed
   * - 3
     - RING_SWITCH
     - The RING_SWITCH status of any stream rose
   * - 4
     - THRESHOLD
     - A window sum rose above its threshold
   * - 5
     - WRITE_ERROR
     - An AXI write response was an error
   * - 6
     - DROP
     - A block was dropped (no header, bad stream, no buffer, no bank, engine busy or full drop
       queue) or discarded because its ring was full
   * - 7
     - MEMORY_CORRECTED
     - The output added a nonzero count to COUNT_MEMORY_CORRECTED
   * - 8
     - MEMORY_UNCORRECTABLE
     - The output added a nonzero count to COUNT_MEMORY_UNCORRECTABLE

Event counters
~~~~~~~~~~~~~~

The counters are 32 bits wide, stop at all ones and are cleared only by reset. Each counts one-cycle
event pulses of the ingest or the output DMA, except the two memory counters, which add a block's
memory counts (section Memory protection).

A counter takes each count at the end of the cycle that the table gives. Because a read returns the
value of its setup cycle, it shows the count when its setup phase is in the next cycle or later.

.. list-table:: Event counters
   :header-rows: 1

   * - Register
     - Counts
     - Counted at the end of
   * - COUNT_DISCARDED_DISABLED
     - Blocks discarded because the decoder was disabled at their first beat
     - The cycle after the block's first beat
   * - COUNT_DROPPED_NO_HEADER
     - Blocks dropped without a header
     - The cycle after the block's first beat
   * - COUNT_DROPPED_BAD_STREAM
     - Blocks dropped for an invalid stream tag (at or above the stream count, or a ring without slots)
     - The cycle after the block's first beat
   * - COUNT_DROPPED_NO_BUFFER
     - Blocks dropped because no buffer was free
     - The cycle after the block's first beat
   * - COUNT_DROPPED_NO_BANK
     - Blocks dropped because no syndrome bank was free
     - The cycle after the block's first beat
   * - COUNT_DROPPED_ENGINE_BUSY
     - Blocks dropped at their ``tlast`` because no engine could take them
     - The cycle after the block's ``tlast``
   * - COUNT_STALE_HEADER
     - Headers discarded as stale
     - The cycle after the newer header is accepted
   * - COUNT_OVER_LENGTH
     - Blocks with more than ``ROWS * COLS`` beats
     - The third cycle after the block's first beat past ``ROWS * COLS``
   * - COUNT_DROPPED_QUEUE_FULL
     - Drops that found the DMA queue full and left no record
     - The second cycle after the block's first beat
   * - COUNT_DISCARDED_RING_FULL
     - Blocks discarded because their ring was full
     - The cycle after the block's ring-full check (section Indices)
   * - COUNT_WRITE_ERROR
     - AXI write error responses
     - The cycle after the response is accepted
   * - COUNT_MEMORY_CORRECTED
     - Buffer reads that corrected a flipped bit, summed over blocks
     - The cycle after the output is done with the block (section Counts and flag)
   * - COUNT_MEMORY_UNCORRECTABLE
     - Buffer reads that found an uncorrectable word, summed over blocks
     - The cycle after the output is done with the block (section Counts and flag)

Timebase
--------

The timebase is a 64-bit count of clock cycles. It reads zero in the first cycle after reset is
released and increases by one every cycle.

The sync input sync_i is asynchronous and passes a two-flop synchronizer. Let E0 be the first
rising clock edge at which sync_i is sampled high. The timebase reads the value of TIME_LOAD_HI and
TIME_LOAD_LO in the cycle that follows edge E2, two edges after E0, and counts up by one from
there. The load value is taken in the cycle before E2. Only a rising edge loads, so sync_i must go
low and high again for the next load. A sync_i held high through reset loads once after reset. Its E0 is the edge that ends the first cycle after reset, because the synchronizer is held in reset until then, so the timebase reads the load value from the fourth cycle after reset.
Because sync_i is asynchronous, an edge that comes too close to E0 can be sampled one edge later.
Hold sync_i high for at least two clk_i cycles, and low for at least two between pulses, so that every
pulse loads once.

A read of TIME_LO returns bits 31 to 0 of the count and copies bits 63 to 32 into a latch. A read
of TIME_HI returns the latch, so you should read TIME_LO first and TIME_HI second to get one
consistent 64-bit value.

Statistics
----------

For every stream the statistics keep a running total of each count, and the sum of each count over
the stream's last eight decoded blocks. Dropped blocks and blocks discarded for a full ring are
ignored. STAT_FILL gives the number of decoded blocks in the window (0 to 8), and until the window is
full the missing blocks count as zero. The totals are 32 bits wide and stop at all ones. They and the
window sums are cleared only by reset.

A decoded block's record is issued in the second cycle after its last data response is accepted.
A record issued by the DMA in cycle t is taken into the stream's STAT_FILL, totals and window sums
together, at the end of cycle t + 1. At the end of cycle t + 2 each window sum is compared with its
threshold in the active configuration. If the sum before the block was at or below the threshold and
the sum after it is above, the stream's STAT_CROSSED bit for that count is set and the THRESHOLD
interrupt cause is raised, once for the block however many counts crossed. A sum that stays above its
threshold raises nothing more until it has fallen to or below the threshold and risen above it again.
Writing one to a STAT_CROSSED bit clears it one cycle after the access phase, and a crossing in the
same cycle leaves it set.

Reset
-----

``rst_ni`` resets every flop of the block's control state. It is asserted asynchronously and released
synchronously through a two-flop synchronizer, so the logic leaves reset on the second rising edge of
``clk_i`` after ``rst_ni`` rises. While the logic is in reset, ``data_rsp_o.tready``,
``header_rsp_o.tready`` and ``apb_rsp_o.pready`` are low and ``axi_req_o`` has no valid request. No
transfer is accepted on any port while in reset.

After reset the decoder is disabled, both ``tready`` outputs are high, and every block is discarded and
counted until software has configured the rings and enabled the decoder. Every block buffer is cleared
after reset, which takes 256 cycles. A block that starts in that time is dropped for ``NO_BUFFER``, or is
discarded because the decoder is still disabled. The source must resume at a block boundary after a reset,
as a demodulator that shares the reset does. A header that is presented when reset ends is accepted in
the first cycle and belongs to the next block. A data beat in the first cycle after reset is taken like
any later beat. ``pready`` rises one cycle later, in time for the access phase of a register transfer
set up in the first cycle (section Bus protocol).

Meeting requests
----------------

Several requests can meet on one resource in the same cycle. The table gives the outcome of each case.
Where a case is not listed, the two requests touch different state and their order does not matter.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A header beat and a block's first beat
     - The header is a candidate of that block
   * - A lost row ending and a pass-1 result that fails, in one cycle
     - Both rows enter the pass-1 failed-row list, in consecutive cycles, and the list holds them in
       rank order before the hand-off
   * - A commit and an open block
     - The commit takes effect at the end of the block's ``tlast`` cycle. The block keeps the
       configuration it captured, and a block that starts in the next cycle runs under the new one
   * - A commit and a block's first beat in the same cycle
     - The beat opens a block, so the commit waits for that block's ``tlast``. A one-beat block is
       its own ``tlast``, so the commit takes effect at the end of that cycle and the block keeps the
       old configuration
   * - A block's ``tlast`` and the decode-complete of the last block of its preferred engine in cycle
       ``T`` or ``T + 1``
     - The preferred engine is free, so the block takes it if the other engine is free soon, and is
       dropped for ``ENGINE_BUSY`` if not. With one engine the block is kept
   * - A block's ``tlast`` and the decode-complete of the last block of the other engine, the one the
       block does not prefer, in cycle ``T`` or ``T + 1``
     - The other engine is free. The block still takes its preferred engine if that engine is free.
       Otherwise it takes the other engine if the preferred engine's last block completes by
       ``T + ROWS * COLS + 1``, and is dropped for ``ENGINE_BUSY`` if not
   * - A block's ``tlast`` and the decode-complete of an engine's last block in cycle ``T + 2``
     - That engine is not free for the block. It is free soon, so it does not keep the block from the
       other engine. With one engine the block is dropped for ``ENGINE_BUSY``
   * - A block's ``tlast`` in the cycle of the last kept block's hand-off (``Tp + D0``)
     - The hand-off check holds. The engine of the last kept block is busy, so the block can take only
       the other engine
   * - Decode-completes of both engines in one cycle
     - Both blocks are ready in that cycle, and both banks are free from the next cycle. A block whose
       ``tlast`` is in that cycle or the one before finds both engines free and takes its preferred
       engine. The output serves the two blocks in arrival order
   * - Decode-completes of both engines and a block dropped for ``ENGINE_BUSY`` reaching ``T + D0``, all
       in one cycle
     - All three blocks are ready in that cycle and none is lost. All three banks are free from the next
       cycle, and the output serves the three blocks in arrival order
   * - A block's first beat in the last cycle that a bank is held (the decode-complete at ``T + L`` of a
       kept block, or ``T + D0`` of a block dropped for ``ENGINE_BUSY``)
     - The bank is still held in that cycle, so the block takes another free bank or is dropped for
       ``NO_BANK``
   * - A block's first beat in the first free cycle of a bank (``T + L + 1`` after a kept block,
       ``T + D0 + 1`` after a block dropped for ``ENGINE_BUSY``)
     - The bank is free in that cycle. The block takes the lowest-numbered free bank, which may be this
       one
   * - A buffer's clear finishing and a block's first beat
     - The buffer becomes free in the next cycle, so the block does not get it
   * - A consumer index write and the ring-full check of a block
     - The check uses the value before the write
   * - A consumer index write and a ring switch of the stream
     - The switch wins and the consumer index restarts at 0
   * - A write of one to ``RING_SWITCH`` and a new switch of the stream in the cycle after the access
       phase, in which the clear acts
     - The bit stays set
   * - A commit that changes a stream's ring and the first beat of a block of that stream
     - The commit waits for the block's ``tlast``. If the block gets a record and so carries the
       pending change, the commit is refused, also when the block is one beat long
   * - A pending ring change and a drop record refused for want of queue room
     - The block captures nothing, so the change stays uncaptured and can still be replaced
   * - A write of one to an interrupt status bit and a new event of that cause
     - The bit stays set
   * - A write of one to a ``STAT_CROSSED`` bit and a new crossing in the cycle after the access phase,
       in which the clear acts
     - The bit stays set
   * - A counter read whose setup phase is the cycle in which the counter takes a count
     - The read returns the value before that count
   * - A ``TIME_LO`` read and a sync load
     - The read returns the count of its setup cycle
   * - A drop record leaving the queue and a new drop record when the queue holds twelve
     - The new drop record is refused and counted
