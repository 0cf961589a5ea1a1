Dandenong-ECC design description
================================

Dandenong-ECC is built as one clock domain around four block buffers and two decode engines. A block
enters at one byte per cycle and is framed, paired with its header and written into a free buffer. While
it arrives, the ingest front end computes the syndromes of each row, decodes each intact row in engine 0
(pass 1), applies the fixes to the bytes on their way into the buffer and accumulates the column
syndromes of the corrected bytes. At the block's ``tlast`` the ingest chooses the engine that will decode
it, and a fixed time ``D0`` later that engine's pass scheduler takes the block over and runs the later
column and row passes from the stored syndromes alone. The engine's corrector applies their fixes to the
buffer with read-modify-writes and keeps both syndrome sets current. At exactly ``T + L`` the block is
complete, and the output DMA writes its data and status record into the ring of its stream.

The two engines decode different blocks, never one block together, so a block's decode is the same in
either engine and a block can run up to twelve passes while blocks arrive back to back. The build
parameter ``ENGINES`` (1 or 2) sets the count, and a one-engine build behaves as the single-engine
release, with at most six passes.

This document describes the microarchitecture as built, for you as the designer who places the block on
a chip. What is visible at the ports and in the registers is specified in the interface specification,
and you will find references to its sections here rather than repeats of it.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Modules
     - Memories
   * - Top level
     - ``dnd_top``, ``dnd_reset_sync``, ``dnd_sync``
     - none
   * - Buffer pool
     - ``dnd_buffer_pool``, ``dnd_ram_1rw``
     - 4 block buffers
   * - Syndrome store
     - ``dnd_syndrome_store``, ``dnd_ram_1r1w``
     - 3 banks of column syndromes, row syndromes and row erasure info (2 with one engine)
   * - Ingest front end
     - ``dnd_ingest`` and ``dnd_ingest_header``, ``_admission``, ``_framer``, ``_row_syndrome``,
       ``_first_pass``, ``_row_fifo``, ``_col_accum``, ``_writer``, ``_lost_walker``, ``_tally``
     - row FIFO
   * - Decode engine
     - ``dnd_engine``, ``dnd_kes``, ``dnd_chien_forney``
     - flops only
   * - Pass scheduler and corrector
     - ``dnd_pass_scheduler``, ``dnd_corrector``
     - flops only
   * - Output DMA
     - ``dnd_dma`` and ``dnd_dma_queue``, ``_ring``, ``_fetch``, ``_packer``, ``_writer``, ``_skid``
     - flops only
   * - Registers, timebase, statistics
     - ``dnd_regs`` and ``dnd_regs_decode``, ``_read``, ``_config``, ``dnd_timebase``, ``dnd_stats``
     - statistics history

All modules share ``dnd_pkg``, which holds the geometry functions, the configuration struct and the job,
result, hand-off and completion structs that pass between units. Each unit takes the build descriptor
(``build_t``) as a parameter, so one set of sources serves all builds. The shared ``dnd_fifo`` (flop
storage, first-word fall-through) is used for the small queues.

Top level
---------

``dnd_top`` contains only wiring, the reset synchronizer, elaboration checks of the build parameters and
the ownership assertions. The request and response structs of the ports are type parameters, as listed in
the interface specification, section Ports. The units are connected by the structs below.

Each engine is built in the generate block ``g_engine[e]``, which holds a ``dnd_engine`` (``u_engine``), a
``dnd_pass_scheduler`` (``u_pass_scheduler``, parameter ``ENGINE = e``) and a ``dnd_corrector``
(``u_corrector``), with the signals between them. Every signal that leaves an engine is an array of
``MAX_ENGINES`` entries indexed by the engine, also in a one-engine build. There, entry 1 is tied off in
``g_absent``: the engine reads as released, and every request, decode-complete and completion is low.
The store, the pool and the DMA ignore it.

Only engine 0 has the pass-1 port. Engine 1 is built with ``FIRST_PASS = 0``, and its pass-1 inputs are
tied low.

.. list-table:: Connections between units
   :header-rows: 1

   * - From
     - To
     - Carries
   * - Ingest
     - Engine 0
     - Pass-1 jobs (``job_t``) and their results (``result_t``), on a separate port
   * - Ingest
     - Buffer pool, store
     - Allocation, 16-byte word writes, bank binding, column read-modify-writes, row writes, lost marks,
       and the engine that takes a buffer at the hand-off
   * - Ingest
     - Schedulers
     - Hand-off at ``T + D0`` (``handoff_t``), taken by the scheduler of the engine it names
   * - Each scheduler
     - Ingest
     - Engine release, early release (engine choice) and bank release
   * - Each scheduler
     - Store, buffer pool
     - Decoding bank with its valid flag, and decode-complete with its buffer
   * - Each scheduler
     - Its engine and corrector
     - Later-pass jobs, decoding buffer and raw mode
   * - Each corrector
     - Its scheduler
     - One ``cw_done_t`` per finished codeword, and an idle flag
   * - Ingest, schedulers
     - DMA
     - Arrival context (``block_ctx_t``), one completion (``completion_t``) per engine, drop at ``T + D0``
   * - DMA
     - Statistics, registers
     - Each issued record, ring indices, events

Buffer pool and memories
------------------------

The pool holds four buffers of 2,366 words of 16 bytes. Byte ``a`` of a block is lane ``a mod 16`` of word
``a / 16``, so the block is stored in matrix order, packed. Each buffer is ten one-port macros of 256
words, and the top four bits of the word address select the macro.

Each buffer has one ownership state (free, filling, decoding or draining) kept in the pool, and a
decoding buffer also records its engine in a flop of its own, loaded from ``fill_engine_i`` with
``fill_done_i`` at the hand-off. A one-engine build loads zero. The state and the engine flop together
name the owner:

.. list-table:: Owner of a buffer
   :header-rows: 1

   * - State
     - Engine flop
     - Owner
     - Port that reaches the macros
   * - Free
     - any
     - Pool
     - none
   * - Filling
     - any
     - Ingest
     - Ingest word writes
   * - Decoding
     - 0
     - Engine 0
     - Corrector 0, read-modify-write
   * - Decoding
     - 1
     - Engine 1
     - Corrector 1, read-modify-write
   * - Draining, clear under way
     - any
     - Pool
     - Clear
   * - Draining, no clear
     - any
     - Output
     - DMA reads

A buffer moves from filling to decoding at the hand-off, from decoding to draining at the decode-complete of
its own engine, and from filling straight to draining when its block is dropped at ``tlast``. Both engines
can complete in the same cycle, and their two buffers then move to draining together. When the DMA reports
that it is done with a buffer, the pool writes zeros into all ten macros in parallel for 256 cycles and then
frees the buffer. After reset each buffer starts in draining with a clear under way. The lowest free buffer
is offered from a register, so a buffer whose clear ends in cycle ``t`` can be allocated from ``t + 1``.

The port selects of each buffer are decoded from its state and engine flops alone, so they settle early
in the cycle, and the address and write data of the ingest, the two correctors and the DMA meet in one
AND-OR level. The second corrector port widens that level by one input and adds no mux level to the
corrector's write-back into the macros (section Timing budget at 360 MHz). The pool alone synthesizes
with +436 ps of setup slack (``make synth SYNTH_TOP=dnd_buffer_pool``).

Read data of each corrector and of the DMA is taken from the macro outputs through the buffer and macro
select and registered in the pool, so reads have a latency of two cycles (``BUF_READ_LATENCY``). A
one-engine build has no logic behind the second corrector port and ignores its inputs.

.. list-table:: Ownership checks of the pool
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_fill_done_filling``, ``a_fill_engine_built``
     - A hand-off names a filling buffer and an engine of the build
   * - ``a_decode_done_decoding``
     - A decode-complete of engine ``e`` names a buffer that engine ``e`` decodes
   * - ``a_corr_owner``, ``a_corr_engine``
     - Corrector ``e`` reaches only a decoding buffer of engine ``e``
   * - ``a_decode_done_apart``, ``a_corr_apart``
     - The two engines never name one buffer in the same cycle
   * - ``a_port_from_owner``, ``a_one_owner_selected``
     - A macro is reached only by the buffer's owner or its clear

Word protection
~~~~~~~~~~~~~~~

Every buffer word is stored with nine check bits of a Hsiao (137,128) code, and the pool's ports carry the
137-bit word. ``dnd_ram_1rw`` places the check bits in a ``fakeram7_256x32`` beside each data macro, at the
same address and enable, so the pool and its clients never see the split. The code's columns are given in
the interface specification, section Memory protection. ``dnd_pkg`` builds them with the constant
functions ``secded_column`` and ``secded_row``, which the encoder (``dnd_secded_encode``) and the checker
(``dnd_secded_check``) use as fixed XOR networks.

Every writer encodes. The ingest word writer computes the check bits of each word in the cycle before its
write register, and applies the block's test flip there, so the write leaves at the same cycle as before.
The clear writes the zero word, whose check bits are zero. The corrector writes back the word it read with
fresh check bits, and the two readers check every word. The checker gives the corrected data, a corrected
and an uncorrectable flag, and the check bits of its data output. Those are the stored check bits when a
data bit was corrected and the stored bits XOR the syndrome otherwise, so a read-modify-write never needs
to encode the read data again.

RAM wrappers
~~~~~~~~~~~~

Each array sits behind ``dnd_ram_1rw`` or ``dnd_ram_1r1w``. An array of 4,096 bits or fewer is built from
flops, and a larger one from ASAP7 macros. ``dnd_ram_1rw`` tiles ``fakeram_256x128``, and a remainder of
up to 32 bits, such as the check bits of a buffer word, takes a ``fakeram7_256x32``. ``dnd_ram_1r1w``
chooses among ``fakeregfile_128x64``, ``fakeregfile_64x64`` and ``fakeregfile_32x46`` the tiling with the
least total macro area. Simulation uses one behavioural model for each kind of macro, ``dnd_fakeram``
and ``dnd_fakeregfile``, with the width (and for the register files the depth) as a parameter. Synthesis
uses the macro names, selected by ``SYNTHESIS``.

.. list-table:: Memories of the default build
   :header-rows: 1

   * - Memory
     - Copies
     - Words x bits
     - Ports
     - Mapping
   * - Block buffer
     - 4
     - 2,366 x 137 (10 x 256 x 128 data, 10 x 256 x 9 check bits)
     - 1RW
     - 40 x ``fakeram_256x128``, 40 x ``fakeram7_256x32``
   * - Column syndromes
     - 3 banks
     - 182 x 128
     - 1R1W
     - 4 x ``fakeregfile_128x64`` per bank
   * - Row syndromes
     - 3 banks
     - 208 x 80
     - 1R1W
     - 4 x ``fakeregfile_128x64`` per bank
   * - Row erasure info
     - 3 banks
     - 208 x 86 (10 positions, count, overflow)
     - 1R1W
     - 4 x ``fakeregfile_128x64`` per bank
   * - Row FIFO bytes
     - 1
     - 512 x 8
     - 1R1W
     - flops (4,096 bits)
   * - Statistics history
     - 1
     - 64 x 80 (8 streams x 8 blocks x 5 counts)
     - 1R1W
     - 4 x ``fakeregfile_32x46``

The default build therefore has 120 macros, 36 of them ``fakeregfile_128x64`` in the store. The third
bank adds 12 register files and leaves the tiling of each array as it was, and a one-engine build has
two banks and 108 macros. In the one-stream build the history (640 bits) is in flops, and in the small
geometry all arrays except the buffers are in flops. The row FIFO depth follows
``D0`` and is 512 bytes in all three Chien builds.

The macro libraries give timing only, so the wrappers promise no more than a plain synchronous read.
Read data is defined in the cycle after a read and in no other cycle. When a read of ``dnd_ram_1r1w``
meets a write of the same word, the wrapper drops the read, so the macro never sees such a collision, and
the read data of that cycle is undefined. Every client that can collide forwards the written word instead
of using the read data.

.. list-table:: Read data of the wrappers
   :header-rows: 1

   * - Case
     - Macros
     - Flops
   * - Cycle after a read
     - The word read
     - The word read
   * - Cycle after a write or an idle cycle (``dnd_ram_1rw``)
     - Undefined
     - The last word read
   * - Cycle after a cycle with ``read_i`` low (``dnd_ram_1r1w``)
     - Undefined
     - The last word read
   * - Cycle after a read that met a write of the same word (``dnd_ram_1r1w``)
     - Undefined (read dropped)
     - The old word

Arrays in flops therefore give stronger guarantees than the macros. No client relies on them, and the
collision assertions are checked in every build, so an array can move between flops and macros when a
parameter changes its size.

The simulation models return an unknown word wherever the table says undefined: X in the four-state
simulator, and a random word from ``$urandom`` in Verilator. A client that used such a word would
therefore fail its test.

The register-file write mask is tied to all ones and is assumed to be active high. The libraries do not
state its polarity, and no full-word write can be made independent of it, so this remains a stated
assumption until it is checked against the PDK's own models.

.. list-table:: Collisions and their handling
   :header-rows: 1

   * - Memory
     - Hazard
     - Handling
     - Assertion
   * - Block buffer
     - Read data after a write or an idle cycle
     - The pool registers the macro output in the cycle after each read, and its clients use only that
       register
     - ``a_corr_data_defined``, ``a_dma_data_defined``
   * - Column syndromes, filling bank
     - The accumulator reads the column it wrote in the same cycle (a row of one byte)
     - The last written entry is forwarded
     - ``a_collision_forwarded`` (accumulator)
   * - Column and row syndromes, decoding bank
     - The corrector reads a cross entry that the previous codeword writes in the same cycle
     - The written entry is forwarded
     - ``a_cross_collision_forwarded``, ``a_own_write_apart_from_cross_read`` (corrector)
   * - All syndrome arrays
     - A read meets a write of the same entry from another client
     - Cannot occur. Each bank has one owner at a time, so the ingest and the engines never share a
       bank. In a pass the scheduler reads each entry of the pass kind before the corrector zeroes it,
       the cross writes go to the other array, and the barrier waits for the corrector to finish
     - ``a_fill_col_read_owner`` and the other owner checks, ``a_sched_col_collision``,
       ``a_sched_row_collision`` (store)
   * - Row FIFO bytes
     - A read meets a write of the same entry when the array is full
     - Cannot occur, because fewer than ``D0`` later bytes arrive before a byte leaves the FIFO and the
       array has at least ``D0`` entries
     - ``a_bytes_no_collision``
   * - Statistics history
     - A read meets the write-back of the previous record
     - Cannot occur, because the head pointer of the stream has moved on
     - ``history_no_collision``

Every client samples store, FIFO and history read data only in the cycle after its read.

Syndrome store
--------------

The store has three banks, one for the block that the ingest fills and one for each engine's decoding
block (``syndrome_banks``, one more than the engines, so a one-engine build has two). Each bank holds a
column syndrome array, a row syndrome array and a row erasure info array. Only the lanes below the
parity count are stored. The flags of each entry are flops: a valid bit per column and per row entry, a
valid bit per info entry, a nonzero bit per column and row entry, and a lost bit per row.

A block binds the lowest free bank at its first beat, and the binding clears all valid and nonzero bits
of that bank in one cycle. The lost bits are cleared at the same time. An entry that is not valid reads
as zero, because the valid bit is registered alongside the RAM read and gates the returned word. Nothing
in the store is ever swept, and the RAM contents after reset do not matter. The ingest chooses the bank
and frees it again, from the cycle after the block's decode-complete or after ``T + D0`` for a block
dropped for ``ENGINE_BUSY``, so the store sees only the bind.

Each bank has one owner at a time. Engine ``e`` owns the bank named by ``decode_bank_i[e]`` while
``decode_valid_i[e]`` is high, and the ingest owns every other bank. The owner selects the bank's read and
write ports, so the two engines and the ingest reach their own banks in the same cycle without sharing a
port, and the address and data of each port pass one three-way mux. The selects are decoded from
``decode_valid_i`` and ``decode_bank_i`` alone, which the schedulers drive from flops, so they settle
early in the cycle. They are not registered again in the store, because the scheduler issues its first
read in the cycle after the hand-off, and a second register would hand it the bank one cycle too late.

.. list-table:: Port muxes of one bank
   :header-rows: 1

   * - Port
     - While engine ``e`` owns the bank
     - While the ingest owns the bank
   * - Column read
     - Scheduler ``e`` in a column pass, corrector ``e`` (cross read) in a row pass
     - Column accumulator
   * - Column write
     - Corrector ``e`` (cross write, or the zero write of an accepted column)
     - Column accumulator
   * - Row read
     - Scheduler ``e`` in a row pass, corrector ``e`` (cross read) in a column pass
     - none
   * - Row write
     - Corrector ``e`` (cross write, or the zero write of an accepted row)
     - First pass (row end or pass-1 result)
   * - Info read
     - Scheduler ``e``, at the address of its row read
     - none
   * - Info write
     - none
     - First pass, with the row write

Each engine's read returns come from the bank that its read named. The bank code is registered with the
read, beside the entry's valid bit, so the return passes a select on flops and the zero gate. A bank
code past the last bank selects zero.

The nonzero bit of an entry is rewritten with each write of that entry, so each scheduler reads the
failure bitmaps of its bank directly. The bitmaps follow ``decode_bank_i[e]`` whether or not the engine
decodes, because the scheduler samples them in the cycle after the hand-off, and a bank code past the
last bank reads as zero. The lost bit of a row is set by the ingest (one row per write, or every row
from a given index on for missing rows) and is cleared for a whole bank by the scheduler of the engine
that decodes it.

The write data of each source is tested for zero ahead of the owner mux, which keeps the OR trees off
the path from the owner select into the nonzero flags. The store alone synthesizes with +483 ps of setup
slack (``make synth SYNTH_TOP=dnd_syndrome_store``).

.. list-table:: Store ports
   :header-rows: 1

   * - Side
     - Client
     - Accesses
   * - Filling banks (named per access)
     - Ingest
     - Bind, column read and write (accumulation), row syndrome and info write, lost marks
   * - Bank of engine ``e`` (``decode_bank_i[e]``)
     - Scheduler ``e``
     - Column or row read per job, with the row's info, the bitmaps and the lost clear
   * - Bank of engine ``e``
     - Corrector ``e``
     - Cross read and write of the other dimension, zero write of the codeword's entry

The decoding side is an array of ``MAX_ENGINES`` port sets. A one-engine build ignores set 1, whatever
it carries, and returns zero on its outputs.

Each array has one read and one write port. Within an engine's bank the scheduler reads the array of the
pass kind while the corrector reads the other one, so no port is shared.

.. list-table:: Ownership checks of the store
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_bind_bank``
     - A bind names a built bank that no engine decodes. A bind in the first cycle after the engine's
       ``decode_valid_i`` falls is legal
   * - ``a_fill_col_read_owner`` and the other fill owner checks
     - Every ingest access names a bank that no engine decodes
   * - ``a_decode_bank_built``, ``a_access_while_decoding``
     - An engine decodes a built bank and reaches the store only while it decodes
   * - ``a_one_engine``
     - Two engines never decode one bank
   * - ``a_decode_starts_bound``
     - A decode starts only on a bank that the ingest has bound since that bank's last decode

Ingest front end
----------------

The ingest runs from the data and header ports to the buffer writes and the hand-off. Every block in it
holds a syndrome bank from its first beat to its hand-off, so it can hold as many blocks as there are
banks, and each item in its pipeline carries the two-bit bank of its block. Per-bank registers keep the
captured buffer, mode, pass count and policy, the hand-off timer, the kept and squash flags and the chosen
engine.

``tready`` of both streams is the synchronized reset itself, so no beat is taken while the logic behind it
is in reset.

Header pairing
~~~~~~~~~~~~~~

``dnd_ingest_header`` keeps the newest accepted header in a holding register with a flag that records
whether an older candidate was displaced. A header accepted in the cycle of a first beat is used directly
by that beat. Each displaced header is signalled as stale, and the first beat of each framed block
empties the register, whether the block is admitted or not. The rule itself is in the interface
specification, section Header stream.

Admission and hand-off
~~~~~~~~~~~~~~~~~~~~~~

``dnd_ingest_admission`` holds the header pairing, the admission decision, the arrival and drop contexts
and the ring-change report. The per-bank registers, the hand-off timers and the event counts stay in
``dnd_ingest``, which passes the bank busy flags in and takes the decision back.

Admission is decided in the cycle of the first beat from the active configuration, the header, the
stream's slot count, the pool's free buffer and the bank busy flags. A build has one bank more than it has
engines, and the banks it does not build read as busy. An admitted block allocates the lowest free buffer
and the lowest free bank, binds the bank one cycle later and sends its arrival context to the DMA. A
block refused for want of a buffer or a bank sends a drop context instead. The context register is loaded
at every first beat, and only ``arrival_valid_o`` and the drop reason wait for the decision, which keeps
the header pairing off the enable of the context flops. The DMA queue reads the
context only while ``arrival_valid_o`` is asserted. Every later stage takes the pass count, policy, raw
mode and ring from the block's own copy (per-bank registers and the arrival context), never from the
active configuration, so a commit at the block's ``tlast`` cannot reach it. The test flip is kept in the
per-bank registers only, where the word writer reads it. The statistics thresholds are the one setting
read live: the compare uses the active copy when the record lands, as the interface specification,
section Statistics, requires.

In the same cycle the ingest raises ``ring_capture_o`` for the block's stream if the stream has a
pending ring change and the block gets a record. A drop context gets a record only if the DMA queue has
room for it, which the queue reports for that cycle on ``drop_room_o``. The capture is combinational
because a one-beat block ends in its first cycle, and a commit can take effect at the end of it. Each
stream's bit compares the header's stream tag with its own number, so no stream multiplexer lies on the
path into the commit logic.

At ``tlast`` the bank's hand-off timer is loaded and the block's engine is chosen. Each scheduler reports
two flags every cycle:

.. list-table:: Scheduler flags read at ``tlast``
   :header-rows: 1

   * - Flag
     - High when
   * - ``engine_release_o``
     - No block is decoding, or its decode-complete is in this cycle or the next
   * - ``engine_release_soon_o``
     - No block is decoding, or its decode-complete is at most ``ROWS * COLS + 1`` cycles away

The block prefers the engine that the last kept block did not take, and after reset engine 0. It takes the
preferred engine if that engine is released and the other one is released soon, else the other engine if
that one is released and the preferred one is released soon. The second flag keeps a short block from taking
the last free engine while the other engine's block completes later than the earliest ``tlast`` of a full
block behind it, because that full block would then find both engines busy. A block is also refused while a
kept block of another bank still waits for its hand-off. The schedulers' flags cover a block only from its
hand-off, so until then they would show the waiting block's engine as free and free soon. A refused block is
dropped for ``ENGINE_BUSY``. It is squashed, its entries still in the row FIFO are discarded, its pass-1
results are ignored and nothing more is written for it. In a one-engine build the choice reduces to engine 0
being released.

The timer fires at ``T + D0 - 1`` and the hand-off (``handoff_valid_o`` with ``fill_done_o`` or
``fill_drop_o``) is registered at ``T + D0``, with the chosen engine in ``handoff_o.engine``. A dropped
block holds its bank through that cycle, and the bank is free from the next. A kept block holds its bank
until its scheduler releases it in the cycle of decode-complete, and the bank is free from the next cycle.
Both schedulers and the drop can release a bank in one cycle, each a different one.

Framer
~~~~~~

``dnd_ingest_framer`` registers each beat and then places it. It implements the row indexing of the
interface specification, section Framing, with counters and compares only. The beat register clears the
row-start mark of a ``tlast`` beat as it captures it, so such a mark takes no part in framing and its
byte is stored like an unmarked one.

Two distance records run beside the beat count, one from the last accepted mark and one from the held
mark. Each record has a span that saturates at the acceptance distance (137), a phase counter modulo 182
that starts at 92, and a rounds counter that steps when the phase wraps. The rounds counter therefore holds ``d / 182`` rounded
half up, and the new row index is the old one plus the larger of one and that count.

When a mark arrives at least 137 bytes after a held mark, the framer uses the held mark only if its
distance lies nearer a multiple of 182 than the distance from the accepted mark. The distance to the
nearest multiple is read from the phase as ``|phase - 91|``, because the phase runs 91 ahead of the
distance. The two values are compared on the next-state side of the distance records and the result is
registered with them, so the decision at a mark starts from one flop (``held_nearer_q``). An assertion
checks that this flag always agrees with the compare of the current records.

A third record, without a span, runs from the accepted mark before the last one. When a mark is accepted,
the framer loads it from the record that measured the new mark (the held record if the held mark opened
a row) and keeps the row gap and the edge distance ``|phase - 91|`` that the new mark had from it. An
ignored mark re-anchors the row when this record shows an edge distance no larger than the stored one,
the stored one is nonzero, the edge distance is at most 2 (``GRID_SLACK``) and its rounds count equals the
row gap. The compare is again made on the next-state side and registered (``reanchor_ok_q``), and an
assertion keeps the flag in step. A re-anchor restarts the accepted record, clears the held mark and marks
the row lost, while the column count runs on.

A first beat without a mark sets ``unanchored_q``, and the next mark clears it. While the flag is set, the
accepted record is the distance from the first beat and no mark can be held, so its rounds count is the
row that the mark opens. A count of zero re-anchors row 0 without a mark before it, and any other count
accepts the mark at that row with the first beat as the mark before. The decision uses only the flag and
a zero test of the registered rounds count. Assertions check both outcomes and that every other re-anchor
lies within two bytes of the grid.

The framer emits each placed byte with its row and column, and a row-end record when a row ends at an
accepted mark or at ``tlast``. The record gives the bytes stored, the lost flag, the number of rows
skipped after the row and whether the row is the block's last. A mark that opens a row past the last row
closes the block's rows, and its record sets ``past_end``. The first pass then reports ``ROWS`` rows
received for the block, where a row ended at ``tlast`` reports its own index plus one. The framer ends at
most one row per cycle.

Over-length does not depend on the rows. A counter is loaded with ``ROWS * COLS - 1`` at the first beat
of every block and counts down on each later beat. The beat after the one that takes it to zero is the
first past ``ROWS * COLS``, and a flag registered one beat ahead (``over_next_q``) raises
``over_length_event_o`` for that beat. The counter then stays at zero, so a block is flagged once. The
compare works on the registered count and not on the decremented one, to keep the path short.

The two outputs serve different readers. ``over_length_event_o`` drives COUNT_OVER_LENGTH and is raised
for every block, also one that was dropped at its first beat or discarded while the decoder was disabled,
because the counter counts blocks by their beats alone. ``over_length_o`` is raised only for a stored
block, with its bank on ``over_length_bank_o``, and feeds the tally, from which the record of a decoded
block takes its flag. A drop record carries no over-length flag.

Row syndromes and candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dnd_ingest_row_syndrome`` multiplies each byte by its per-lane weight and adds it into the row's
syndromes. The weight of column 0 is ``alpha^(j*(COLS-1))``, and each byte steps it by a constant
``alpha^-j``, so the per-byte logic is one variable multiply and one XOR per lane. Each stored byte's rank
(0 when flagged, else 1 plus its reliability) is compared with the block's cutoff, and a candidate is
inserted into the row's ranked list in its own cycle. The list keeps the ``ROW_PARITY`` lowest-ranked
candidates, and an eleventh candidate sets the row's overflow bit. The row score adds ``8 - rank`` for
every stored byte. A row that ends at ``tlast`` reads the list's next state, so the list is final in the
same cycle as the syndromes. A row that ends at a mark
leaves out the byte of that beat, and a row that ends at ``tlast`` takes it in. Because the framer clears
the mark of a ``tlast`` beat, it never ends two rows in one cycle, so each row end is registered as it
arrives and an assertion checks that the two kinds never come together.

First pass
~~~~~~~~~~

``dnd_ingest_first_pass`` turns each row-end event of a live (not squashed) block into store writes and,
for an intact row, into a pass-1 job. Under ``FLAGS`` the job carries the row's candidates when the row did
not overflow. Under ``WEIGHTED`` it carries all of them when there are at most ``k`` and the list did not
overflow, else the first ``min(k, ROW_PARITY - 2)`` with the ``cut`` bit set. These are the lowest-ranked
because the list is kept in rank order. The job waits in a two-entry queue, and the row's syndromes and info wait in
a four-entry pending queue that pairs the results, which return in order.

A lost row is written to the store when it ends. A pass-1 result of an intact row writes zero syndromes
if the word was accepted and the raw syndromes if it failed. Because a lost row's write and a result can
arrive in the same cycle on the one write port, the result waits one cycle in a holding register and lost
rows go first. Each result goes into a four-entry fix FIFO toward the row FIFO, with its fixes if the
word was accepted and with none if it failed.

Lost rows and skipped rows are sent as row ranges to ``dnd_ingest_lost_walker``, which sets one lost bit
per cycle. The rows after a block's last row are marked missing with one write that sets all lost bits
from that index on.

Row FIFO and fix merge
~~~~~~~~~~~~~~~~~~~~~~

``dnd_ingest_row_fifo`` queues each placed byte in arrival order in a byte array of
``2^ceil(log2(D0))`` entries, and each row-end event in an eight-entry descriptor FIFO. The row base
address ``row * 182`` is formed by a constant multiply when the descriptor is pushed. The head row is
released one byte per cycle, as follows:

* A lost row is released at once, with no fix.
* An intact row is released only when the head of the fix FIFO is its result. Its fixes, which arrive
  in ascending position, are XORed into the matching bytes as they pass.
* A row of a squashed block is discarded in one cycle by moving the read pointer past its bytes.

Because an intact row waits for its result, a pause in ``tvalid`` cannot let a byte reach the buffer
before its fix. Each released row also produces a row outcome (failed or not, and its skip count) for the
tally.

Column accumulator and writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dnd_ingest_col_accum`` adds each released byte, with its fix applied, into the column syndromes of the
filling bank. It has three stages (exponent ``j*(ROWS-1-r) mod 255`` by folding, ``alpha`` table lookup,
and product) and reads the column entry during the product stage. The write follows one cycle after the
read. Consecutive bytes can hit the same column only when a row holds a single byte. The read then meets
the write of the same entry and its data is undefined, so the last written entry is forwarded.

``dnd_ingest_writer`` gathers released bytes into 16-byte words and writes a word when the address moves
on or the block ends. Lanes that received no byte are written as zero, which matches the cleared buffer.
In raw mode the writer stores the bytes as received, while the accumulator still adds the fixed bytes,
so the syndromes and all counts are those of corrected mode.

Tally and failure list
~~~~~~~~~~~~~~~~~~~~~~

``dnd_ingest_tally`` keeps per bank the counts that go into the record (rows with first-pass errors,
symbols corrected and erasures used in pass 1), the lost-rows and over-length flags, the rows received
and the pass-1 failure list. The list takes each failed row as it fails, followed one per cycle by the
rows skipped after it, and keeps the ``COL_PARITY`` highest-ranked positions (16 in the default build) in
rank order with the total count. Lost and missing rows take the top key and the others their score, so
that a lost row that fails after an intact one still ranks first. The hand-off copies all of it to the
scheduler.

Ranked list
~~~~~~~~~~~

``dnd_ranked_list`` holds up to ``DEPTH`` entries of a key and a value in ascending order of the two
taken together. It serves three places: the row's candidates (key the rank, value the column), the
pass-1 failed rows of each bank in the tally, and each scheduler's failed codewords of a later pass (key
the inverted failure key of a row or zero for a column, value the index). An insertion compares the new
entry with every held entry in parallel and shifts the larger ones down by one place, so it takes one
cycle whatever the list holds and the last entry falls off a full list. A clear and an insertion in one
cycle leave the new entry alone in the list. Entries past the count read as zero, so a job can take the
positions as they are.

Decode engine
-------------

The engine has two stages, the key-equation solver and the Chien search with Forney's formula. Both have
an occupancy that depends only on the codeword kind and the build, never on the data. In engine 0, pass-1
row jobs of the filling block and later-pass jobs of the decoding block share the stages.

The parameter ``FIRST_PASS`` builds the pass-1 port. Engine 1 is built without it (``FIRST_PASS = 0``):
its pass-1 inputs are ignored, its pass-1 outputs are held low, and the pass-1 place and pending count
are not built, so its stages serve later-pass jobs alone. The pass-1 results of every block therefore
return to the ingest's fix merge on the one path from engine 0.

Key-equation solver
~~~~~~~~~~~~~~~~~~~

``dnd_kes`` is an inversionless reformulated Berlekamp-Massey array with 16 evaluator cells and 17
locator cells. It runs one iteration per cycle, ``p`` iterations per codeword (``p`` the parity count).
The first ``f`` iterations multiply in the erasure factors ``alpha^(n-1-position)``. The exponents
``n-1-position`` are formed when the job is accepted and shifted once per iteration, so an iteration only
looks up the antilog table on a register. The first factor is read at accept from a per-kind table
indexed by the position. The remaining iterations are ordinary riBM steps. The evaluator is stored
rotated by the iteration count, so cell 0 always holds the discrepancy and no summation is needed. The
register length starts at ``f`` and follows the length rule offset by the erasures. The result carries
the locator, the evaluator and the register length ``L_r``. The next job is accepted in the last
iteration of the current one.

Chien search and Forney
~~~~~~~~~~~~~~~~~~~~~~~

``dnd_chien_forney`` tests ``P`` positions per cycle (``CHIEN_LANES``). On loading a word it scales the
locator and evaluator terms so that lane 0 of group 0 is position 0, and each later group steps the terms
by a constant multiply. Lanes past the last valid position are masked in the final group. Behind the scan
a five-stage pipeline evaluates both polynomials in every lane, detects the roots and looks up the inverse
of the locator's odd part, forms the error values with one multiply, ranks the roots of each group and
appends them to the fix list in position order. The acceptance rule of the interface
specification, section Acceptance, is applied at the end, and a rejected or force-failed word leaves with
no fixes.

Occupancy and latency
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Occupancy per codeword, in cycles
   :header-rows: 1

   * - Stage
     - Row, P = 4 / 8 / 16
     - Column, P = 4 / 8 / 16
     - Accept to result
   * - Solver
     - 10
     - 16
     - occupancy + 1
   * - Chien and Forney
     - 46 / 23 / 12
     - 52 / 26 / 13
     - occupancy + 5
   * - Corrector
     - 20
     - 32
     - occupancy + 4

Note that a stage accepts its next word in the last cycle of the current one, so the occupancy is also the
issue interval.

Stage FIFOs and pass-1 priority
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Between the solver and the Chien stage there are two places, one entry for pass-1 words and two for
later-pass words. The solver takes a pass-1 job whenever one is waiting and its place has room, counting
words still in the solver, and takes a later job only when no pass-1 job is waiting. The Chien stage always
takes a pass-1 word first, and takes a later word only with a place reserved in the two-entry result FIFO
toward the corrector. Pass-1 results leave on a separate port and are not stalled. A stalled corrector
therefore backs up the later-pass path only, and a pass-1 job waits at most one column codeword in each
stage. The worst pass-1 decode time ``F`` in the interface specification, section Latency, is made of these
two waits, the row's occupancies and the pipeline cycles.

.. list-table:: Later-pass time per pass kind (default geometry)
   :header-rows: 1

   * - P
     - Column pass (182 codewords)
     - Bottleneck
     - Later row pass (208 codewords)
     - Bottleneck
   * - 4
     - 12,841
     - Chien
     - 12,973
     - Chien
   * - 8
     - 5,949
     - corrector
     - 5,567
     - Chien
   * - 16
     - 5,914
     - corrector
     - 4,243
     - corrector

These are the worst-case pass times of the latency formula, including the rows of the next block that
take the engine during the pass.

Pass scheduler and corrector
----------------------------

Passes and barriers
~~~~~~~~~~~~~~~~~~~

Each engine has its own ``dnd_pass_scheduler``, whose parameter ``ENGINE`` is the engine's index. It takes
a hand-off only if the block is kept and ``handoff_i.engine`` names its engine, and ignores every other
one. It starts with pass 2 and steps through the captured pass count, at most twelve in a two-engine build
and six in a one-engine build. Passes 2, 4 and so on are column passes and the odd ones row passes. In a
pass it issues one store read per codeword in index order and builds the job in the next cycle from the
returned syndromes, so jobs can be issued every two cycles, far faster than any stage takes them. The job
carries the erasures chosen by the pass policy.

.. list-table:: Erasures of a later-pass job
   :header-rows: 1

   * - Pass
     - Policy
     - Erasures
   * - Column
     - FAILED
     - The previous row pass's failure list if its count is at most ``COL_PARITY``, else none
   * - Row
     - FAILED
     - The previous column pass's failure list if its count is at most ``ROW_PARITY``, else none
   * - Row
     - FLAGS
     - The row's stored flag positions, none if the row overflowed
   * - Any
     - NONE
     - None

A pass is complete when all jobs have been issued, the corrector has reported all codewords and is idle.
The scheduler then spends one barrier cycle, in which the current failure list becomes the previous one
and the lost bits may be cleared, and starts the next pass. After the last pass a settle cycle captures
the bitmaps (row nonzero or lost, column nonzero or every column while a lost bit remains) from the store
flags, and two pipelined stages count them in 16-bit groups. The ``+ 4`` term of the latency formula
covers these cycles.

Erasure lists
~~~~~~~~~~~~~

Failures are recorded as the corrector reports them, with a full count, so nothing is searched at the
barrier. A job whose weighted list was cut carries the ``cut`` bit, and the Chien and Forney stage adds
two to the demand of its capacity compare for it (``2e + f + 2`` at most the parity count), so such a word
is accepted only if two parity symbols are left over.

The failed codewords of a pass are kept in a ranked list of ``max(ROW_PARITY, COL_PARITY)`` entries (16 in
the default build). A row pass can take up to ``ROW_PARITY`` failed columns as erasures and a column pass
up to ``COL_PARITY`` failed rows, so the list is sized for the larger count. A column pass keeps its first
failed columns in column order. A row pass keeps its highest-ranked failed rows, with a lost row's key at
the top and an intact row's score taken from its row info when its job is built. The barrier loads every
entry of the list into the erasure list of the next pass. The list for pass 2 is the pass-1 list from the
hand-off, which keeps ``COL_PARITY`` rows.

The failure key (``key``, a lost bit and the score) is set in the job and travels with it through the
key-equation solver, the Chien and Forney stage and the corrector, in the registers that already carry
the index and the ``cut`` bit, and the scheduler inserts a failed row with the key of its done report. No
store of keys is kept in the scheduler, so any number of codewords can be in flight. Column jobs and
pass-1 jobs carry a zero key.

The weighted rule is the function ``weighted_take`` of ``dnd_pkg``, which both the pass-1 job builder and
the scheduler call. Given a count ``n``, an overflow bit, a limit and the parity count, it takes all ``n``
when ``n`` is at most the limit and the list did not overflow, and otherwise takes ``min(limit, parity -
2)`` and sets the ``cut`` bit. A ``WEIGHTED`` row pass gives it the row's candidate count and overflow bit
with ``k``. A ``WEIGHTED`` column pass gives it the full count of failed rows of the previous row pass,
with no overflow, and ``F``, and takes the entries from the head of the ranked list.

Lost marks
~~~~~~~~~~

In a row pass a row whose lost bit is set gets a job with ``force_fail`` and no erasures. It passes
through the engine like any row, is rejected, changes nothing and counts as failed. The lost bits of the
decoding bank are cleared in the barrier cycle of a column pass that ended with at most ``ROW_PARITY``
failed columns, so the first job of the next row pass and a final bitmap capture both see them cleared.

The lost bits are never cleared in a block that had more than ``COL_PARITY`` rows lost or missing at the
hand-off. The scheduler counts the lost bits of the decoding bank in the cycle after the hand-off, in the
same 16-bit groups as the record counts, adds the groups in the next cycle and compares the total with
``COL_PARITY`` in the cycle after that. The result gates the clear. A population count of 208 bits does
not fit in one cycle at 360 MHz, and the first barrier comes at least two cycles per column after the
hand-off, so the three cycles cost no time. ``a_lost_count_before_barrier`` checks that the count is ready
at every barrier.

Record bitmaps
~~~~~~~~~~~~~~

The counts ``rows_uncorrectable`` and ``cols_uncorrectable`` are always the populations of the bitmaps
captured in the settle cycle. If any lost bit is still set in that cycle, every column of the geometry is
captured as failed instead of the column nonzero flags. The OR of the lost bits comes from the same store
flags as the row bitmap, and the column count follows without a change to the counting stages.

A raw block holds the bytes as received, so its record must also mark what was failed at the hand-off
(interface specification, section Bitmaps and counts). For a raw block the scheduler keeps a second pair
of bitmaps, row nonzero or lost and column nonzero, taken from the store flags in the cycle after the
hand-off. It cannot take them in the hand-off cycle itself, because the flags follow ``decode_bank_o``,
which changes at that edge. No later-pass result reaches the store that early. For a corrected block the
second pair is cleared.

The completion carries the OR of the two pairs, and the counts are taken from the settle capture alone.
In a one-pass block the second pair adds nothing to the first. The second pair is sized to the geometry
and adds 390 flops in the default build. The OR is the only gate between the flops and the completion,
and the scheduler alone synthesizes with +883 ps of setup slack
(``make synth SYNTH_TOP=dnd_pass_scheduler``).

Decode-complete timer
~~~~~~~~~~~~~~~~~~~~~

The timer is loaded at the hand-off with ``L - D0 - 1`` for the captured pass count, from a constant table
computed at elaboration by ``decode_latency``, and fires at ``T + L``. The table has an entry for each
value of the four-bit pass count, and the counts that the build does not run load zero. The timer is as
wide as ``L`` of the build's largest pass count needs: 16 bits in the default build, where twelve passes
take 63,834 cycles, and 18 bits with four Chien lanes, where they take 142,265. The firing cycle raises
decode-complete to the pool, sends the completion with the bitmaps, counts and timebase value to the DMA,
and releases the bank to the ingest. The scheduler asserts that all passes and the counts have finished by
then, at every pass count.

.. list-table:: Scheduler outputs to the ingest and the store
   :header-rows: 1

   * - Output
     - Value
   * - ``engine_release_o``
     - High when no block is timed, or the timer is within one cycle of firing, and low in the hand-off
       cycle of a block for this engine
   * - ``engine_release_soon_o``
     - High when no block is timed, or the timer fires within ``ROWS * COLS + 1`` cycles. In the hand-off
       cycle it is high if the new block's ``L - D0`` is at most ``ROWS * COLS + 1``
   * - ``bank_release_valid_o``, ``bank_release_o``
     - The decoding bank, in the cycle of decode-complete
   * - ``decode_valid_o``, ``decode_bank_o``
     - High from the cycle after the hand-off to decode-complete, with the bank the engine owns

In the default build the early release is high in the hand-off cycle of a block of up to seven passes
and low from eight passes on.

Corrector
~~~~~~~~~

``dnd_corrector`` accepts one later-pass result every ``2p`` cycles and processes it in a fixed window of
``2p`` cycles, whatever the number of fixes. Three stages prepare the window:

* Stage 0 marks the valid fixes, counts the nonzero ones and multiplies the row number by ``COLS`` (the
  codeword index of a row, the fix position in a column).
* Stage 1 adds the column offset to form byte addresses and folds the cross-syndrome exponents modulo 255.
* Stage 2 splits addresses into word and lane, marks the first fix of each word as its leader and looks up
  the cross multipliers.

In the window, buffer accesses are paired as read, read, write, write for fixes ``2k`` and ``2k+1``, and
only leaders access the buffer. The write mask of a leader merges all fixes of the codeword in the same
word, because a second read of that word would return stale data. The write data is the registered read
data XORed with the registered mask, which keeps the rate at two cycles per fix.

Each fix also updates the other dimension. A row fix changes the syndromes of its column, and a column
fix those of its row. The cross entry is read on even slots and written back two cycles later, and a read
that meets the previous codeword's write of the same entry takes the forwarded value. An accepted word
writes zero to its own entry in the first cycle of its window. A failed word changes nothing. In
raw mode the buffer writes are suppressed and everything else is performed.

The corrector checks every word it reads with the buffer word code in the write cycle itself, between the
pool's read register and the write, so the slots, the rate and ``L`` are unchanged. A word with one flipped
bit is written back corrected, with the codeword's fixes and fresh check bits, so the flip is scrubbed. An
uncorrectable word is written back poisoned: its data as read with the fixes added, and the check bits of
that data XOR 0x003, so every later read finds it uncorrectable again. Because the code is linear, the new
check bits are the checker's check bits XOR those of the fix mask. In stage 2 each fix value is placed in
its lane of an otherwise zero word and encoded by its own ``dnd_secded_encode``, the encoder that the
ingest writer and the checker use, and the check bits are merged per word beside the data mask. This leaves only the check and
one XOR on the write path. Each codeword reports its corrected and uncorrectable reads when it is done, raw
mode included, and the scheduler adds them over the later passes into the block's memory counts.

Output DMA
----------

``dnd_dma`` serves blocks in arrival order from ``dnd_dma_queue``, a 16-entry queue with four places for
blocks that hold a buffer and twelve for drop records. Decode-completes and drops at ``tlast`` are stored
per buffer as ready marks, and the head is served once its buffer is marked, or at once for a drop
record.

Up to three marks arrive in one cycle:

.. list-table:: Ready marks of the queue
   :header-rows: 1

   * - Mark
     - Input
     - Cycle
   * - Decode-complete of engine 0
     - ``completion_valid_i[0]`` with ``completion_i[0]``
     - ``T + L``
   * - Decode-complete of engine 1
     - ``completion_valid_i[1]`` with ``completion_i[1]``
     - ``T + L``
   * - Drop at ``tlast`` for ``ENGINE_BUSY``
     - ``fill_drop_i`` with ``fill_buffer_i``
     - ``T + D0``

Each mark names its own buffer, so every buffer takes at most one mark in a cycle and none is lost. Each
buffer has a done flop and a dropped flop, set by the OR of the marks that name it, and a completion
register loaded from the engine whose mark it is. A one-engine build decodes no mark from entry 1.
``a_completions_apart`` and ``a_one_end_per_buffer`` check that no two marks name one buffer, and
``a_mark_kept`` that every mark holds until the buffer is released.

Blocks of different pass counts complete out of arrival order, and a block that completes before an
older one keeps its mark and its buffer until the head reaches it. Records, producer indices and the
statistics therefore follow arrival order, and nothing after the queue sees the engines.

Room for a drop record is settled in the cycle of the block's first beat, one cycle before its context
arrives. The queue adds a drop arriving in that cycle to the drop count and registers whether the sum
is below twelve, so a drop record that leaves in the first-beat cycle still counts. The same bit, taken
before the register, is ``drop_room_o``, so the ingest and the queue always agree on which drop records
are refused.

The service state machine runs ring, check, data, build and record states. In the ring state
``dnd_dma_ring`` applies a ring switch if the head block captured other ring fields than the stream's
current ones. If the head block carries a pending ring change, ``dnd_dma_ring`` also raises the stream's
``ring_reached_o`` in that state, with the block's epoch bit on ``ring_reached_epoch_o``, whether the
ring switches or not. The carried bit and the epoch are registered from the head in the idle state,
like the ring comparison. The check state tests the ring-full rule and computes the next slot and record
address. The slot address is kept per stream and stepped by the stride, so no multiplier is needed.

For a decoded block ``dnd_dma_fetch`` walks the data rows of the buffer (192 segments of 172 bytes, each
starting at ``r * 182``) or the whole block in raw mode. It checks every word it reads with the buffer
word code in one added register stage, delivers a single flip corrected and an uncorrectable word as read,
and counts both kinds of read for the record. It moves the used bytes of each word to lane 0 and passes
them through a five-entry FIFO with read credits, one entry more than before the check stage so that the
drain still reads one word per cycle. ``dnd_dma_packer`` packs them into beats of the
AXI width. ``dnd_dma_writer`` cuts the area into bursts that stop at 16 beats, at a 4 KB boundary and at the
end of the area, presents AW from flops, and hands each accepted address to the W side through an
eight-entry FIFO, so W does not lead AW and at most eight bursts are outstanding. W leaves through a
register slice (``dnd_dma_skid``). ``b_ready`` is the synchronized reset itself, as ``tready`` is, so it
is high from the first cycle out of reset and no response is taken while the writer's counters are in
reset. When the last data response returns, the record is built from the queue entry, the completion and
the drain time and written as one burst. Its memory counts are the completion's (the corrector's reads)
plus the drain's, and the same sums leave for the two memory counters one cycle after the block is
finished, by its record's response or by a discard for a full ring. Its response advances the producer index and releases the
buffer to the pool's clear. The protocol rules are given in the interface
specification, section Output.

Registers, timebase and statistics
----------------------------------

``dnd_regs`` is an APB4 slave with zero wait states. The address is decoded in the setup phase, read data
and the error response are registered there, and writes take effect at the end of the access phase.
``dnd_regs`` keeps the APB phases, the live registers, the interrupt logic and the event counters.
``dnd_regs_decode`` turns the address into a hit, a read-only flag, the read area and one select per
writable register. ``dnd_regs_read`` gathers the words of each area, registers the word of every area in
the setup phase and picks the area in the access phase. The types, the area bounds and the counter
addresses that these modules share are in ``dnd_regs_pkg``, which also includes the register map.

Statistics reads are handled differently, because the address decode leaves too little of the setup cycle
to select a stream's words. The setup phase registers only the decoded stream, count index and kind.
``dnd_stats`` selects the stream's totals, window sums and fill count from the registered stream in the
access phase, and ``dnd_regs_read`` picks the word. The edge that loads the stream can also update that
stream, so ``dnd_stats`` then returns the values that the update replaced: the totals from a register that
keeps them, and the window sums and fill count from the compare stage. A read therefore returns the value
of its setup cycle, as for the other registers. Writes of ones to ``STAT_CROSSED`` reach ``dnd_stats`` as
registered clear bits one cycle after the access phase, so no APB input reaches a statistics register in
the cycle in which it is decoded.

``dnd_regs_config`` holds the shadow and active copies of ``cfg_t``. It checks the shadow one cycle ahead,
which is why a commit does not apply in the cycle after a shadow write, and copies it at a block boundary,
that is in a cycle with ``block_open_i`` low or ``block_end_i`` high. Both come from the ingest and follow
``tvalid`` and ``tlast`` of the current beat, so the copy made at the end of a ``tlast`` cycle is what the
next block's first beat sees. It also tracks one ring change per stream with three bits:

.. list-table:: Ring change state per stream
   :header-rows: 1

   * - Bit
     - Set
     - Cleared
   * - pending (``RING_PENDING``)
     - By a commit that changes the ring to one with slots
     - By a commit that changes the ring to one without slots, or by a reached pulse of the current epoch
   * - captured
     - By a capture from the ingest while pending
     - With pending, and by every commit that changes the ring
   * - epoch
     - Toggles when a reached pulse ends the change
     - Reset only

The ingest reads the pending and epoch bits of the block's stream at the first beat and stores them in
the block context (``ring_change`` and ``ring_epoch`` of ``block_ctx_t``). In the same cycle it raises
``ring_capture_o`` for the stream if the block gets a record (section Admission and hand-off). A block
whose drop record the queue refuses raises nothing, so the change stays uncaptured and a later commit
can replace it. A commit that changes a ring is refused while ``RING_SWITCH``, captured or the capture of
the current cycle is set. The capture of the current cycle is included because a one-beat block captures
at the boundary where the commit takes effect, and the block's first beat comes before the commit.

The epoch is needed because every block that gets a record while a change is pending carries it. When a
change ends without a switch, the next change can be committed and captured while later blocks that carry
the old change still wait in the queue, and those must not end the new one. Blocks that carry the old
change were all admitted before the new commit, so they leave the queue before any block of the new
change and one bit tells them apart. A replaced change keeps the epoch, because no queued block carries
it. The reached pulse clears pending at the same clock edge at which the DMA sets ``RING_SWITCH``, so no
commit can slip between the two.

The capture path runs from the header and data ports through the ingest's admission into the commit
check and the enable of the active copy. The commit check itself stays one cycle ahead, and only the
capture of the current cycle and the boundary are taken combinationally.

The ``LATENCY`` register reads a constant table from ``decode_latency``. Event counters, interrupt status
and the per-stream live registers are flops. The register map is in the interface specification, section
Register map.

``dnd_timebase`` is a 64-bit counter. ``sync_i`` passes a two-flop ``dnd_sync`` and an edge detector, and
the rising edge loads the programmed value.

``dnd_stats`` takes each record of a decoded block into a three-stage pipeline. The first stage reads the
history entry about to be replaced, the second updates the 20-bit window sums and the saturating 32-bit
totals, and the third compares the sums with the thresholds. Each stream has a head pointer and a fill
count (0 to 8) in reset flops, and an entry is subtracted only once the window is full, so the history
RAM needs no initialization. The head pointer advances in the first stage, because the next block of the
stream reads the history one cycle later. The fill count is written in the second stage together with the
sums and totals, so STAT_FILL and the window sums always describe the same blocks. The first stage
therefore adds a block of the same stream that is still in the second stage when it decides whether the
window is full.

Clocking and reset
------------------

The design has one clock, ``clk_i``, at 360 MHz (2,778 ps). There are no clock gates, generated clocks or
multicycle paths. The two asynchronous inputs are ``rst_ni`` and ``sync_i``, and each enters a two-flop
``dnd_sync``. The constraints in ``syn/`` declare false paths from these two ports only and budget 30 %
of the period outside the other ports.

``rst_ni`` is asserted asynchronously and released through ``dnd_reset_sync``. The synchronized reset
(``rst_n``) drives the asynchronous reset of all control flops. Its release is timed as an
ordinary path from the synchronizer, so you must build the reset tree to meet recovery and removal at
360 MHz. RAM contents and data-path
registers are not reset. The design does not depend on them, because the buffers are cleared after reset,
the store has reset valid flags and the statistics have reset fill counts.

Timing budget at 360 MHz
------------------------

Each pipeline stage is sized for one GF(2^8) variable multiply plus a few XOR levels. Multiplies by
constants are XOR networks and are not counted against that budget. The paths below are the ones the
structure was built around.

.. list-table:: Pipelined paths
   :header-rows: 1

   * - Path
     - How it is cut
   * - Row syndromes
     - One variable multiply and XOR per lane per byte, the next weight by a registered constant multiply
   * - Row index
     - Beat registered first, distance by counters and compares, no divide
   * - Row base address
     - ``row * COLS`` formed when the row descriptor is pushed, added to the column at release
   * - Column accumulation
     - Exponent, table lookup and product in three stages, then read-modify-write with forwarding
   * - Solver iteration
     - Discrepancy in a register (rotated evaluator), two multiplies and an XOR per cell, erasure
       locator looked up on a registered exponent
   * - Chien and Forney
     - Term stepping, lane evaluation, root and inverse, error value, rank and placement in separate stages
   * - Corrector address and multipliers
     - Multiply by ``COLS``, add and fold, split and lookup in three stages before the window
   * - Corrector read-modify-write
     - Macro output registered in the pool, then the word check and correction, the registered mask XOR
       and the check bits (stored ones XOR the mask's, prepared two stages earlier) to the macro
   * - Bitmap counts
     - 16-bit group counts, then their sum, each registered
   * - Store reads
     - Valid bit registered with the read, zero gating after the RAM output
   * - Owner selects of the pool and the store
     - Decoded from flops alone (each buffer's state and engine, each scheduler's ``decode_valid_o`` and
       ``decode_bank_o``), so the address and data of a second engine add one AND-OR input and no level
   * - DMA data
     - Buffer read, lane shift, packing and W each registered, AW from flops
   * - Statistics
     - History read, sum update and threshold compare in separate stages

Synthesis of the default build of release 1.0 at the slow corner (``make synth``) met the 2,778 ps clock
with a worst setup slack of +292 ps before layout. The worst paths are in the statistics block, from the
update counts into the totals, and no solver path is among the ten worst. The first runs failed in three
places, which were fixed in the RTL: the output DMA selected the queue head, the stream's ring and the next
slot address in one cycle, so the head, the ring state, the ring comparison and a one-hot stream select are
now registered, and the 64-bit address sums are split into halves. The register read multiplexer is split by
address area in the setup phase, the statistics start their sums from registered values and select the
stream of a read from a register loaded in the setup phase, and the timebase flags the all-ones state of its
low half one cycle ahead, so the high half increments from a flop. With the buffer word code of release 1.1
the default build met the clock with +3.8 ps before layout, again on statistics paths, and the longest path
of the synthesis estimate of the layout was the corrector's write-back into a check-bit macro, through the
word check, with 7 ps to spare.

The second engine puts two correctors on each buffer's port and two engines on each bank's ports. The
write-back now passes the wider AND-OR of the pool, and the store's read data passes a select on the bank
code registered with the read before it reaches the corrector. Synthesis of the default build of release
1.2 with two engines (``make synth``) meets the clock with a worst setup slack of +238.5 ps before layout,
on statistics paths again, in 283,864 cells. The synthesis estimate of the layout leaves 15 ps, on the
corrector's write-back into a buffer macro.

.. list-table:: Corrector paths with two engines, synthesis of the default build
   :header-rows: 1

   * - Path
     - Setup slack
   * - Worst path of the build
     - +238.5 ps
   * - Corrector write-back through the pool's port mux into the macros
     - +551.3 ps
   * - Store read through the bank select into the corrector
     - +2,196.2 ps

The ranked lists of release 1.3 insert in the cycle an entry arrives, with one compare of key and value
per entry and a shift. The pass-1 failed-row lists take their insertions from a register behind the
outcome FIFO, because the FIFO's read mux, the key select and the 20-bit compare missed the clock by
29 ps in one cycle. The row list keeps its insertion in the byte's cycle, since ``D0`` must not change.
Synthesis of the default build of the current release 1.3 RTL (``make synth``) meets the clock with a worst
setup slack of +299.3 ps before layout, on statistics paths, in 292,223 cells. The synthesis estimate of the
layout leaves 52 ps, on the corrector's write-back into a buffer macro.

.. list-table:: Paths of the ranked lists, synthesis of the default build of release 1.3
   :header-rows: 1

   * - Path
     - Setup slack
   * - Worst path of the build
     - +299.3 ps
   * - Into the row candidate list
     - +687.6 ps
   * - Into the row end that reads the candidate list's next state
     - +626.1 ps
   * - Into the pass-1 failed-row lists
     - +698.0 ps
   * - Into the later-pass failed-row lists
     - +864.4 ps
   * - Into the later-pass jobs
     - +996.6 ps
   * - Corrector write-back through the pool's port mux into the macros
     - +712.1 ps

Assertions
----------

Each module ends with concurrent assertions and elaboration checks of its parameters. By kind they are:

* Handshakes. Valid and payload hold while stalled on the job, result, beat, AW and W interfaces, and
  all readies are low in reset.
* FIFOs and queues. Counts stay in range, pointers agree with the count, a push always finds room where
  the design relies on it, and the head is stable until popped.
* Buffer ownership. State changes follow the lifecycle, each access comes from the owner of its
  buffer, no two clients share a buffer, a clear runs for one macro depth and a buffer is freed
  only after it. At the top level each corrector accesses only its own scheduler's decoding buffer, the
  two engines never hold the same buffer or bank, and the ingest never writes a bank that an engine
  decodes.
* Store. The two sides do not meet on one port, the scheduler and corrector do not read one array together,
  a read meets a write of the same entry only from its own client, writes stay inside the geometry and a
  nonzero entry is always valid.
* Memories. Every read that meets a write of the same word is forwarded around, and read data is used
  only in the cycle after its read (see the table of collisions under RAM wrappers).
* Ingest. Admission has a free buffer and bank, all writes of a block have landed at its hand-off, no
  write follows a hand-off, store writes go only to a bound bank, and framing keeps rows and columns in
  range with the row index rising. A kept block's engine is released and the engine it leaves is released
  soon, it passes over the preferred engine only when that rule demands it, and bank releases name busy
  banks that are not waiting for a hand-off, two engines never the same one. A mark on a ``tlast`` beat
  opens no row, at most one row ends per cycle, and a block is flagged over-length once, at its first beat
  past ``ROWS * COLS``, whether or not it is stored. A stored block's flag is always counted.
* Engine. Solver and Chien occupancies are exact per kind, a pass-1 job waits within its bound and its
  result returns within a fixed time, an engine built without the pass-1 port never holds a pass-1 word,
  an accepted word has ``2e + f`` within the parity count, and a rejected or force-failed word carries no
  fixes.
* Scheduler and corrector. Results arrive in issue order, job erasures fit the parity count, fix positions
  ascend inside the codeword, correction windows do not overlap, and all passes and count has finished when
  decode-complete fires. The rows of the pass-1 failure list are set in the flags at the hand-off. The
  bitmaps of a corrected or one-pass block equal the settle capture, those of a raw block contain it, and
  the counts are its populations.
* DMA. Bursts stay inside a 4 KB page and are beat aligned, outstanding bursts stay within eight, responses
  are expected and carry ID 0, each buffer has one queue entry, every ready mark names a buffer in service
  that has no mark yet, no two marks of a cycle name one buffer, and the slot address equals
  ``base + producer * stride``.
* Registers, timebase and statistics. APB phases follow the protocol, an address selects at most one
  writable register, the active configuration changes only by a commit between blocks, the interrupt
  equals status and enable, the timebase steps by one except at a load, window sums stay within range
  and the fill count changes only with them.

Changes from the original plan
------------------------------

The built design departs from the original microarchitecture plan in the following places.

The fixed delay line of the ingest became the row FIFO. A row's bytes used to come out a fixed ``D``
cycles after they went in, so a pause in ``tvalid`` in mid-row could let a byte pass before its row's
fixes had returned. An intact row now waits in the FIFO until its pass-1 result is at hand. ``D0`` is set
by the worst pass-1 decode, one row's release and the tail of the writes. At ``P = 8`` it came out about
40 cycles shorter than the plan's estimate, and ``L`` shrank by the same amount.

The four-entry header queue became a holding register. Only the newest candidate is ever used, so the
older ones need no storage and are counted as stale when they are displaced. The fallback to a header
that arrives after the first beat was removed, and a block with no candidate at its first beat is dropped
without a record.

Store generations became valid bits in flops. The plan tagged each entry with a generation bit and
compared it on each read. Clearing one bank's valid bits at the binding is a single cycle of flop writes
and needs no tag in the RAM words. The nonzero and lost bits are flops beside them. The squash bit that
the plan carried in each delay-line entry is now one flag per bank.

The lost mark rule changed. In the plan a lost row stopped being reported failed once a later row pass
accepted it. A lost row can hold misplaced bytes and zeros, so a row decode of it can accept a wrong
word. The lost row now fails every row pass without decoding until a column pass, which takes it as an
erasure, ends with at most ``ROW_PARITY`` failed columns.

Acceptance now uses the solver's register length. The plan compared the root count with the locator
degree. A locator whose degree or root count differs from ``L_r`` does not describe a correctable error
pattern, and the check on ``L_r`` rejects it. The C model applies the same rule.

An ignored row-start mark is now held. In the plan a mark less than 137 bytes after the last accepted one
was simply dropped. A row cut to less than half its length and followed by a full row then put the next
mark less than one and a half rows away, so all later rows moved up by one. The held mark was first taken
as the start of the next row whenever the following mark came a full row after it. That turned a false
mark early in a row, most often a start mark repeated on the next byte, into a shift of every later row
(review case B1). The held mark is now used only when its distance to the following mark lies nearer a
whole number of rows than the distance from the accepted mark. A false mark late enough in a row to be
accepted, most often a start mark also seen on the byte before the true one, still held the true mark,
and the held mark then won at the next row. The true mark now re-anchors the row when it lies at least
as near the row grid of the mark before, so the shift is gone.

Two framing cases of the later review changed the framer again. Stray bytes ahead of the row 0 mark made
the row 0 mark a held mark, which then took row 1 and shifted the block (review case C1). The first mark
after an unmarked first beat is now placed by its rounded distance alone. A false mark after a row cut to
137 to 158 bytes could re-anchor far off the grid and push the true start of the next row into the held
slot, which lost a third row (review case C3). A re-anchor now also needs the mark within two bytes of the
grid of the mark before.

A ring switch now latches. The plan restarted the indices and reported the switch. The built DMA also
keeps the old ring's final producer index, ignores consumer writes and refuses commits that change the
stream's ring until software clears ``RING_SWITCH``. A consumer write meant for the old ring can therefore
not free slots of the new one. The switch bit alone did not stop a second change committed before the
first had reached the output, and the second switch then overwrote the old producer index without a new
interrupt (review case B2). Each stream now has a ``RING_PENDING`` bit from the commit of a ring change
with slots until the output reaches a block that carries the change. A ring change is refused while
``RING_SWITCH`` is set or while a block has captured the pending change. An uncaptured change can be
replaced, so a stream without traffic can always be given a new ring. A first version cleared the bit
only on an adoption or a clear of ``RING_SWITCH``, which locked out idle streams, rings without slots and
changes back to the output's ring.

A commit now takes effect at a block boundary. The plan and the first build waited for a cycle with no
open block, and blocks sent back to back leave no such cycle, so a commit could wait for as long as the
traffic ran (review case C6). Every consumer already used the block's own copy of the configuration, so
the commit now also takes effect at the end of a ``tlast`` cycle. The ingest's capture of a ring change
moved to the first-beat cycle for the one-beat block that this allows. The capture also used to count
blocks whose drop record the queue then refused, which locked further ring changes of an idle stream
(review case C5). The queue now settles the room for a drop record in the first-beat cycle and reports
it to the ingest, so only a block that gets a record captures the change.

The plan of erasure selection by confidence let a weighted word whose list was cut use its two free
parity symbols to correct one error. Decoding the same channel blocks in the reference model showed such
words miscorrected most of the time (review case W5), so a word with a cut list now needs ``2e + f`` to
leave two parity symbols over, and the job carries a ``cut`` bit to the Chien and Forney stage for it. The
pass-1 failed-row lists insert one cycle after the outcome FIFO, because the insertion missed the clock
in the same cycle. The queue of the output keeps the record settings of each entry in an array of its
own, so that neither array of flops holds more than 4,096 bits. One head register holds the head entry
with its settings and is loaded from both arrays at the same index.

The keep rule at ``tlast`` also checks that no kept block of another bank still waits for its hand-off.
The pass-1 failure list holds 16 positions and a count. The row syndromes and the row erasure info are two
arrays instead of one wide word, because the corrector rewrites row syndromes without touching the info.
The corrector window is ``2p`` cycles with no added constant, because its three preparation stages overlap
the previous codeword's window.
