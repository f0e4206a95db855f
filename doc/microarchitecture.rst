Updraft-KVS microarchitecture
=============================

The engine is built from eleven units around a table of 128 request contexts. A
request owns one context from the first beat of its frame until the last beat
of its response has left for the MAC. A context has at most one command
outstanding on any path between units, so most paths have no ready signal and
end in a queue or a pending bitmap with one place per context. The whole block
runs on ``clk`` and is reset synchronously by ``rst_n``.

The ports, frames, host table layout, transaction layer and registers are
specified in the Updraft-KVS interface specification. This guide does not
repeat them and names that document's sections where you need them. It
describes the RTL as it stands in ``rtl/``.

.. list-table:: Units
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Job
     - Files
   * - ``ukv_rx``
     - MAC receive stream, frame checks, CRC-32C key hash, PUT image staging,
       admission
     - ``rtl/rx/``
   * - ``ukv_ctx``
     - Context state, event pipeline, free list, conflict table, backoff wheel
     - ``rtl/ctx/``
   * - ``ukv_val``
     - Slot match, header and key checks, version compare, verdicts
     - ``rtl/val/``
   * - ``ukv_lock``
     - 16 lock slots, CAS, lease, release commands, read-only lock records
     - ``rtl/lock/``
   * - ``ukv_rd``
     - Read commands, 256 read tags, completion placement, timeout sweep,
       request data buffer
     - ``rtl/rd/``
   * - ``ukv_wr``
     - PUT image writes, release writes, MSI writes
     - ``rtl/wr/``
   * - ``ukv_txq``
     - Transmit pool, ordering table, credits, PCIe transmit stream
     - ``rtl/txq/``
   * - ``ukv_rxq``
     - PCIe receive stream, host MMIO, completion routing, receive credits
     - ``rtl/rxq/``
   * - ``ukv_tx``
     - Response frames and checksums, MAC transmit stream
     - ``rtl/tx/``
   * - ``ukv_cache``
     - Object cache entries, lookup hint, copies into a context's region,
       fill capture from answers, flushes and expiry
     - ``rtl/cache/``
   * - ``ukv_csr``
     - Registers, table descriptors, statistics, error log, MSI request
     - ``rtl/csr/``

Shared definitions (message types, the ordering table, register offsets) are
in ``rtl/ukv_pkg.sv``, the interfaces in ``rtl/if/``, the FIFO and the
pipelined word-sum tree in ``rtl/common/`` and the RAM wrappers with the macro
simulation models in ``rtl/ram/``. Every unit has a checker module
(``ukv_<unit>_chk``) that is bound into it through ``rtl/ukv_chk.f`` and
carries the handshake and invariant assertions.

Unit-to-unit paths
------------------

``ukv_top`` instantiates one interface per path. A path marked valid only has
no ready, and its receiver takes a transfer in every cycle. A request and
response path returns its data a fixed number of cycles after the request,
in request order, and the response is always taken.

.. list-table:: Paths
   :header-rows: 1
   :widths: 17 9 9 17 48

   * - Path (interface)
     - From
     - To
     - Handshake
     - One transfer
   * - ``admit_bus`` free offer (``ukv_admit_if``)
     - ctx
     - rx
     - valid, claim
     - A free context number. ``ukv_rx`` claims it on the first beat of a
       frame, and the further contexts of a batch after the frame. The count
       of free contexts, the offered one included, goes with it
   * - ``admit_bus`` admission
     - rx
     - ctx
     - valid only
     - ``admit_t`` (context, drop, PUT, table, hash, key length, value length,
       new object lines, early status, and ``batch_t`` with the batch flag, last
       key, index and group), the 264-bit key record, ``cond_t`` (DELETE,
       conditional, expected version) and ``reply_t`` with the key index
   * - ``stage_bus`` (``ukv_bufwr_if``)
     - rx
     - rd
     - valid/ready
     - One 64-byte PUT image line with its context and line index
   * - ``hint_bus`` (``ukv_hint_if``)
     - cache
     - ctx
     - valid only
     - The context of an admission whose table and hash have a valid cache
       entry, one cycle after the admission
   * - ``copy_bus`` (``ukv_copy_if``)
     - ctx
     - cache
     - valid only
     - ``copy_cmd_t``: context, table and hash of a cached attempt
   * - ``copy_wr_bus`` (``ukv_bufwr_if``)
     - cache
     - rd
     - valid/ready
     - One copied line with its context and line index, written below
       completion writes
   * - ``cacheval_bus`` (``ukv_cacheval_if``)
     - cache
     - val
     - valid/ready
     - ``copy_val_t``: the outcome of a copy with its line 0, line address,
       slot size, copied lines and the filling GET's admission stamp. Taken
       on an input cycle that ``ukv_rd`` leaves free
   * - ``fill_bus`` (``ukv_fill_if``)
     - tx
     - cache
     - valid only
     - One region line of a clean answer, with ``fill_t`` on its first line
   * - ``key_rd_bus`` (``ukv_ctxrd_if``)
     - val
     - ctx
     - request valid only, data one cycle later
     - The key record (key field and key length) of a context, with its
       ``cond_t`` above it in builds with PUT
   * - ``reply_rd_bus`` (``ukv_ctxrd_if``)
     - tx
     - ctx
     - request valid only, data one cycle later
     - The reply record of a context
   * - ``rdcmd_bus`` (``ukv_rdcmd_if``)
     - ctx
     - rd
     - valid only
     - ``rd_cmd_t``: context, kind (``RD_BUCKET``, ``RD_OBJECT``,
       ``RD_VERSION``, ``RD_LINE0``), table, byte address, lines and the
       validator metadata (fresh, locked, PUT or DELETE, charge, new lines,
       signature)
   * - ``rdval_bus`` (``ukv_rdval_if``)
     - rd
     - val
     - valid only
     - ``rd_val_t``: line 0 of a read, the end of the command, or both, with
       status ``RS_OK``, ``RS_CPL_ERROR`` or ``RS_TIMEOUT``
   * - ``verdict_bus`` (``ukv_verdict_if``)
     - val
     - ctx
     - valid only
     - ``verdict_t``: a ``VD_*`` code, candidate line address and size,
       version, value length, attempt count, and the slot of a DELETE's
       search under the lock
   * - ``replay_bus`` (``ukv_replay_if``)
     - ctx
     - val
     - valid/ready
     - A follower's context, its leader's context and the follower's
       validator metadata. The validator decides the leader's stored bucket
       line for the follower and answers on ``verdict_bus``
   * - ``lock_bus`` commands (``ukv_lock_if``)
     - ctx
     - lock
     - valid only
     - ``lock_cmd_t``: ``LK_ACQUIRE``, ``LK_RELEASE``, ``LK_RESTART``,
       ``LK_FINISH`` or ``LK_RETRY`` with the object, the version, the image
       lines, the conditional flag, and for a DELETE's release the bucket
       line and slot
   * - ``lock_bus`` events
     - lock
     - ctx
     - valid only
     - ``lock_evt_t``: ``LE_GRANTED``, ``LE_RELEASED``, ``LE_BUSY``,
       ``LE_ERROR``, ``LE_EXPIRED`` or ``LE_CHANGED`` with a version
   * - ``lockrec_bus`` (``ukv_lockrec_if``)
     - lock
     - val, ctx
     - level
     - The 16 read-only lock records, the object and context of every held
       lock, and the 32-bit stamp counter. ``ukv_ctx`` takes the stamp alone
   * - ``wrcmd_bus`` commands (``ukv_wrcmd_if``)
     - lock
     - wr
     - valid only
     - ``wr_cmd_t``: context, image flag, DELETE flag, table, object line
       address, image lines, release version, deadline, and the bucket line
       and slot of a DELETE. The stamp counter travels beside it as a level
   * - ``wrcmd_bus`` done
     - wr
     - lock
     - valid only
     - The context whose release write has entered ``ukv_txq``, and whether
       its image or DELETE writes were skipped
   * - ``msi_bus`` (``ukv_msi_if``)
     - csr
     - wr
     - valid/ready
     - MSI address and data
   * - ``image_rd_bus`` (``ukv_bufrd_if``)
     - wr
     - rd
     - request valid/ready, data two cycles after the grant
     - One line of a context's region
   * - ``value_rd_bus`` (``ukv_bufrd_if``)
     - tx
     - rd
     - request valid/ready, data two cycles after the grant
     - One line of a context's region
   * - ``rd_txreq_bus`` (``ukv_txreq_if``)
     - rd
     - txq
     - valid/ready
     - One MRd, single beat
   * - ``lock_txreq_bus``
     - lock
     - txq
     - valid/ready
     - One CAS, single beat
   * - ``wr_txreq_bus``
     - wr
     - txq
     - valid/ready
     - One beat of an MWr (image, release or MSI)
   * - ``cpl_txreq_bus``
     - rxq
     - txq
     - valid/ready
     - One Cpl or CplD answering a host read
   * - ``sent_bus`` (``ukv_sent_if``)
     - top
     - rd, lock
     - valid only
     - Tag of one MRd or CAS whose header the link core takes on the PCIe
       transmit stream
   * - ``discard_bus`` cancels (``ukv_discard_if``)
     - lock
     - txq
     - level
     - One cancel bit per lock slot, set while the slot's CAS is overdue and
       unsent
   * - ``discard_bus`` notices
     - txq
     - lock
     - valid only
     - Tag of one CAS removed from the queue without being sent
   * - ``rd_cpl_bus`` (``ukv_cpl_if``)
     - rxq
     - rd
     - valid only
     - One beat of a completion whose tag bits 9:8 are 01 or 10
   * - ``lock_cpl_bus`` (``ukv_cpl_if``)
     - rxq
     - lock
     - valid only
     - One beat of a completion whose tag bits 9:8 are 11
   * - ``mmio_bus`` (``ukv_mmio_if``)
     - rxq
     - csr
     - request valid/ready, read data valid only, in order
     - One 1-DW register read or write
   * - ``resp_bus`` responses (``ukv_resp_if``)
     - ctx
     - tx
     - valid only
     - ``resp_t``: context, status, value length, version
   * - ``resp_bus`` done
     - tx
     - ctx
     - valid only
     - The context whose frame has left
   * - ``cfg_bus`` (``ukv_cfg_if``)
     - csr
     - all
     - level
     - ``cfg_t``, driven straight from the registers
   * - ``*_evt_bus`` (``ukv_event_if``)
     - rx, ctx, val, lock, rd, rxq, tx, cache
     - csr
     - pulses
     - A counter increment vector, one error report and the in-flight
       increment and decrement of a table

``ukv_wr`` and ``ukv_txq`` have no event interface and count nothing.

Storage
-------

RAMs sit behind two wrappers. ``ukv_ram_1r1w`` and ``ukv_ram_1p`` keep an
array of up to 4,096 bits in flops and map a larger one onto ASAP7 macros,
tiling banks in depth and columns in width. Neither wrapper has a write mask,
and neither output holds its value, so every user registers what it needs.
``ukv_fifo`` keeps its entries in a ``ukv_ram_1r1w`` and the head in a
register, holds one entry more than its depth, and has no full flag. Its
writer must bound the occupancy.

.. list-table:: RAMs
   :header-rows: 1
   :widths: 10 32 16 12 30

   * - Unit
     - Array
     - Words x bits
     - Wrapper
     - Macros
   * - ctx
     - Key records
     - 128 x 264
     - 1R1W
     - 5 x ``fakeregfile_128x64``
   * - ctx
     - Reply records
     - 128 x 144
     - 1R1W
     - 3 x ``fakeregfile_128x64``
   * - ctx
     - Admission fields (deadline, stamp, flush generation, bucket index,
       PUT, DELETE and condition flags, table, hash, new lines, early
       status, place in the batch), 150 bits without PUT
     - 128 x 157
     - 1R1W
     - 3 x ``fakeregfile_128x64``
   * - ctx
     - Candidate and result (line address, lines, version, value length)
     - 128 x 89
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - ctx
     - Pending verdict payloads
     - 128 x 103
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - ctx
     - Pending lock event payloads
     - 128 x 41
     - 1R1W
     - 1 x ``fakeregfile_128x64``
   * - ctx
     - Conflict entry fields (owner, owner hash, head, tail)
     - 256 x 53
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - ctx
     - Release records (valid, line address, version)
     - 128 x 77
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - val
     - Candidate list (the bucket line)
     - 128 x 512
     - 1R1W
     - 8 x ``fakeregfile_128x64``
   * - val
     - Line results (v1, v2, stamp, value length, flags)
     - 128 x 109
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - lock
     - Acquire queue (``ukv_fifo``)
     - 128 x 93
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - rd
     - Command queue
     - 128 x 103
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - rd
     - Command base (line, size, table) for follow-ups
     - 128 x 65
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - rd
     - Tag request addresses, for the error log
     - 256 x 64
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - rd
     - Tag issue stamps
     - 256 x 32
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - rd
     - Request data buffer, four banks
     - 4 x 256 x 512
     - 1P
     - 8 x ``fakeram7_256x256``
   * - txq
     - Posted payload, 16 slots of 4 lines with byte enables
     - 64 x 576
     - 1R1W
     - 9 x ``fakeregfile_64x64``
   * - txq
     - Entry store (header and one 8-byte payload word)
     - 32 x 226
     - 1R1W
     - 5 x ``fakeregfile_32x46``
   * - tx
     - Response queue (``ukv_fifo``)
     - 128 x 51
     - 1R1W
     - 1 x ``fakeregfile_128x64``
   * - tx
     - Value ring
     - 64 x 512
     - 1R1W
     - 8 x ``fakeregfile_64x64``
   * - cache
     - Copy queue (``ukv_fifo``)
     - 128 x 42
     - 1R1W
     - 1 x ``fakeregfile_128x64``
   * - cache
     - Entry fields (line address, slot size, copied lines, fill stamp)
     - 128 x 83
     - 1R1W
     - 2 x ``fakeregfile_128x64``
   * - cache
     - Entry data, two banks
     - 2 x 256 x 512
     - 1P
     - 4 x ``fakeram7_256x256``

The request data buffer is 64 KB. Context c owns region lines 8c to 8c+7, and
line l of a region is in bank l mod 4 at address {c, l div 4}. The remaining
models in ``rtl/ram/models/`` are shapes the wrappers can select and are not
used by the current sizes.

The large flop arrays are the per-context control state of ``ukv_ctx``
(phase, flags and error restart count, chain link, arrival queue link,
conflict index, six pending bitmaps), the conflict flags (3 x 256), the backoff wheel (two 256 x 7
slot lists, per-context link, rounds and home slot, and the check register), the per-context
decision state of ``ukv_val``, the 16 lock slots, the 256-slot tag table and
per-context command state of ``ukv_rd``, the 32 x 32 dependency and age
matrices of ``ukv_txq``, the receive FIFOs of ``ukv_rxq``, the 36 counters of
``ukv_csr`` (48 bits plus a 16-bit snapshot each), and the shallow wide FIFOs
that the wrapper keeps in flops (the staging and admission FIFOs of ``ukv_rx``,
the line buffer and command queue of ``ukv_wr``, the descriptor and output
FIFOs of ``ukv_tx``, and the entry tags, line FIFO and message registers of
``ukv_cache``).

ukv_rx
------

``ukv_rx`` accepts a frame only when it can claim a context for it. It raises
``mac_rx_tready`` at a frame start when ``CTRL.ENABLE`` is set, ``ukv_ctx``
offers a free context, one of 8 admission credits is left and the staging FIFO
has room. Inside a frame only staging room is needed. The context claimed on
the first beat travels with every beat of the frame, and a dropped frame gives
it back through the admission path with ``drop`` set.

.. list-table:: Receive pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - in
     - Registers the beat with its context and beat number
   * - S2
     - Keeps beat 0 and the first 26 bytes of beat 1 (the rest of the key)
   * - D3
     - Snapshot of the frame at its last beat
   * - D4
     - Header field checks, key masked past the key length, early status,
       new object lines of a PUT, condition of a PUT or DELETE
   * - D5
     - Frame, IPv4 and UDP length checks, IPv4 header sum tree
   * - D6 to D8
     - IPv4 checksum check, key hash ready (computed from D4 in two cycles),
       UDP checksum joined, first failing check selected
   * - queue
     - 8-entry admission FIFO, popped once every staged line of the frame has
       been written, then one register to ``ukv_ctx``

The opcode decides the length rule and the early status at D3. A DELETE
(0x03) is sized like a GET, so its UDP length must be 56 and its value length
is ignored, in every build. On a PUT or DELETE, bit 0 of the flags byte
(``IF_VERSION``) makes the request conditional on the expected version in
request bytes 12 to 15. ``ukv_rx`` passes the condition to ``ukv_ctx`` in
``admit.cond``: ``is_delete``, ``conditional`` and ``expected``, which is zero
when the request is not conditional. The flag and the expected version of a
GET are ignored. ``admit.admit.is_put`` is set for a PUT alone, and a DELETE
has zero new lines and stages no image.

.. list-table:: Early status, first match wins
   :header-rows: 1
   :widths: 70 30

   * - Condition
     - Status
   * - Opcode is not GET, PUT, DELETE or MULTI_GET
     - UNSUPPORTED
   * - PUT without the PUT path, or with the table's PUT enable clear
     - UNSUPPORTED
   * - DELETE without the PUT path, or with the table's DELETE enable clear
     - UNSUPPORTED
   * - PUT with a value length over 472
     - TOO_LARGE
   * - Conditional PUT or DELETE with an odd expected version
     - VERSION_MISMATCH
   * - Table not built or disabled
     - BAD_TABLE

A table number that is not built has both enables clear. The odd expected
version is answered at once because no committed version is odd, and the
engine must never send a CAS with an odd compare value. The admission FIFO carries the condition
beside each entry in a build with the PUT path. A build without it keeps the
entry at its release 1.0 width and drives ``admit.cond`` to zero.

The UDP checksum (``ukv_rx_udp``) runs beside the pipeline. It masks each beat
to the datagram, puts the pseudo-header fields into the words of the MAC
header, sums 32 words per beat in a three-stage tree and folds the frame's sum
in time for D8. The CRC-32C is linear in the data, so ``ukv_rx_crc`` hashes
three chunks of the key record in parallel and combines them with a constant
for the initial value and final inversion.

``ukv_rx_stage`` writes the PUT image into the context's region while the
frame arrives, for a PUT with a value of at most 472 bytes in a build with the
PUT path. Region line l is frame bytes 64l+50 to 64l+113. Line 0 is rewritten
with a zero version, the key length, flags 0x01 and the little-endian value
length, key bytes past the key length are zeroed, and bytes past the image are
zeroed. One line leaves per beat after the first, plus one more after the last
beat when the image runs past it. The request is held in the admission FIFO
until the write counter has passed the count taken at its last beat, so
``ukv_ctx`` never reads or writes a region that is still being staged. A build
without PUT leaves out ``ukv_rx_stage``, the image sizing at D4 and this wait.

The staging FIFO keeps room for the two lines a beat can add and throttles
``mac_rx_tready``. Its room flag is a register, computed from the occupancy
of the next cycle with the beat accepted in this one, so the ready starts at
registers. The FIFO holds 8 lines in plain registers and the head is read
through the read pointer, so the staging ready of ``ukv_rd`` moves only the
pointer and the count. The admission FIFO cannot overflow because a context
is claimed only with a credit, and the credit returns when its entry pops. The
credit is taken a cycle after the claim, and the room counts it in that
cycle. The write counts that the queued requests wait for are kept in a small
register queue beside the admission FIFO, so that its pop does not wait on
the wide queue head.

``admit.claim`` is built from the two valids and registers only, with
``CTRL.ENABLE`` registered in ``ukv_rx``, and it drives no other logic of the
unit. The registers of ``ukv_rx`` are reset from a registered copy of
``rst_n``. The copy rises in the first cycle after reset and also enables
``mac_rx_tready``, so the ready rises in the second cycle after reset. The
accept of a beat and the claim are not gated by ``rst_n``, which keeps them
off the reset tree. A beat taken in the first cycle of reset is dropped,
because ``ukv_ctx`` and then ``ukv_rx`` are reset.

``ukv_rx`` counts ``RX_FRAMES``, the first failing ``DROP_*`` reason,
``GET_REQUESTS``, ``PUT_REQUESTS`` and ``DELETE_REQUESTS`` at D8. A request
that later answers at once is still counted under its opcode, so a DELETE in
a build without the PUT path counts as a DELETE request.

Note these points when you test it:

- Staging does not look at the table's PUT enable. A PUT that will answer
  UNSUPPORTED still writes its lines, which is harmless because that context
  answers without reading its region.
- A frame longer than 14 bytes plus its IPv4 total length is dropped as
  ``DROP_LENGTH``.
- The first beat after reset is taken as a frame start.
- A conditional request with an odd expected version to a disabled table
  answers VERSION_MISMATCH, not BAD_TABLE.

Batches
~~~~~~~

A MULTI_GET (0x04) of K keys passes D3 to D8 once per key, one key a cycle,
so the keys share the field checks and the hash tree of a single request.
The key fields are kept as the beats arrive. Odd keys lie whole at lane 26 of
beats 1 to 4, and even keys start at lane 58 and end at lane 25 of the next
beat, so every key is written from a fixed lane and no shifter is needed.
Frame starts are held, with ``mac_rx_tready`` low, from the last beat of a
MULTI_GET until its last key has left D3.

K is taken from the UDP length at D3. A MULTI_GET of one beat, or with a UDP
length other than 24 + 32K for K from 1 to 8, issues one key and is dropped.
A batch of more than one key waits at D3 until both the free count of
``ukv_ctx`` and the admission credits cover its K - 1 further contexts. It
then claims them on consecutive cycles and issues its keys in index order on
the following cycles. Nothing else claims while the batch waits, so every
claim finds an offer. The keys share one write count, so they leave the
admission FIFO on consecutive cycles as they entered it. A batch of 8 keys
holds the stream for at least 18 cycles after its last beat.

.. list-table:: Batch handling at D7 and D8
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Rule
   * - Descriptor snapshot
     - The table's presence, ENABLE and GEOMETRY, sampled when the frame
       enters D3 and before the batch waits for contexts. Every key uses the
       sample, so a register write while the batch waits or during its keys
       cannot split the batch or regroup it. Each key carries the sampled
       GEOMETRY to ``ukv_ctx``, which forms all the key's bucket addresses
       from it
   * - Status
     - BAD_TABLE for every key when the table is not built or is disabled in
       the snapshot, otherwise OK
   * - Group
     - D7 compares each hash with the hashes of the batch's earlier keys, and
       D8 masks the differences with the snapshot's geometry. The group is the
       first key with the same bucket index
   * - INFLIGHT
     - The snapshot adds the batch's K keys to a pending count, which raises
       ``inflight_inc`` once a cycle from the next cycle on, so INFLIGHT
       counts the batch while it waits for contexts. A dropped frame raises
       ``inflight_dec`` for each key as it passes D8. ``ukv_ctx`` leaves
       batch admissions out of its own count
   * - Counters
     - ``RX_FRAMES`` and the drop reason once per frame, ``GET_REQUESTS`` and
       ``MGET_KEYS`` per key, ``MGET_FRAMES`` once per batch that passes
   * - Dropped batch
     - Each of the K claimed contexts is admitted with ``drop`` set

Admission field ``batch`` carries ``multi``, ``last`` (on key K - 1), the
index and the group, ``geom`` carries the snapshot's GEOMETRY, and
``reply.index`` repeats the index. All three are zero for every other
request. The UDP checksum of a batch is held until its first key
reaches D8, because the claims can delay that key past the sum.

ukv_ctx
-------

``ukv_ctx`` keeps the state of every context and decides each step of a
request. Events arrive from six sources, and each sets a pending bit of its
context. Verdicts and lock events also write their payload into a RAM indexed
by context, so one place per context is enough because a context has only one
command outstanding.

.. list-table:: Event pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - pick
     - Takes a wake-up first (lowest context). Otherwise it alternates between
       the head of the arrival queue, which holds the pending admits and
       ``VD_FALLBACK`` verdicts, and a rotation over the contexts with another
       pending verdict, a lock event, done or expiry. A context has one pending event at most. When nothing
       is pending, an event arriving in this cycle is taken directly and is
       not queued. The conflict index of the pick comes from per-context
       flops, and for an arriving event it is looked up for every source at
       once before the arrival's priority selects one
   * - S0
     - Holds the event while an older event on the same conflict entry (hash
       bits 7:0) is in S1, S2 or S3. Events of one context share its entry,
       so this also serializes the context. Reads the conflict entry, the
       payload RAMs, the admission fields, the candidate and the release
       record as the event leaves
   * - S1
     - Takes the admission fields, with the bucket index, and the candidate
       from their RAMs, selects the table's base and forms the bucket
       address, table base plus bucket index times 64. Scales the backoff
       span by the verdict's attempt count, and compares that count with
       ``RETRY_BUDGET`` for an ``LE_CHANGED``. Compares the deadline with the
       stamp, and the release record with the candidate
   * - S2
     - Reads phase, flags and chain link, adds the jitter to the backoff span
       and computes the update in ``ukv_ctx_decide``
   * - S3
     - Writes the context and the conflict entry, and emits the read, lock
       and response commands, a backoff, a wake-up and a free

An event leaves the pipeline every cycle unless it is held, and a hold lasts at
most three cycles. An uncontended event therefore reaches S3 four cycles after
it arrives. A directly taken verdict or lock event has its payload written in
its arrival cycle, so the payload RAM read in S0 finds it, and so does the
admission field read of a directly taken admission. The interlock holds the
younger event instead of forwarding the older one's result, so the candidate
RAM, written in S3, is read in S0 only after every older event of the context
has written it.

The cache hint of an admission (``hint``) comes in the cycle after the
admission and sets a flop of its context. S1 reads that flop with the control
state, two cycles after the admission at the earliest (a directly taken
admission is in S0 one cycle after it arrives), so every admission decision
sees its hint without a hold or a forwarding path. Every decision in S3 clears
the flop of its context, and the first decision after an admission is the
admission's own, so the hint is cleared when it is used or skipped and again
when the context is freed. An admission, dropped or not, also clears the flop
of its context, from registers in the next cycle, where the hint wins, so
that the clear stays off the admission port's fan-out.

Admissions and ``VD_FALLBACK`` verdicts are decided in the order they arrive,
so that requests that meet on a conflict entry are decided in arrival order.
They are the only events that join a chain or take ownership of an entry, so
the other verdicts rotate with the lock events and are not held behind an
admission. Admissions and fallbacks that are not taken directly wait in the
arrival queue, a list linked through the contexts (a next pointer per context,
a head and a tail), which takes the admission ahead of a fallback of the same
cycle. A register also holds the head's successor, so a pop loads the new head
from that register instead of reading the links. The next head, successor and
count are formed both with and without a take, and the ready of S0, which
settles late in the cycle, only selects between them. When both the queue and the
rotation have an event, they take turns.
The checker asserts that the queue holds exactly the contexts with a pending
admit or fallback and that no admit or fallback is taken ahead of its head.

The rotation works on 16 groups of 8 contexts. Flops keep, for each group,
whether it has a pending wake-up and whether it has a pending verdict other
than a fallback, lock event, done or expiry. Within every group a context is
picked at once (the lowest wake-up, or the next rotating event after the
group's last grant), and a group is picked among the pending groups (the lowest
for a wake-up, otherwise the next after the last group granted). Each group
also selects the source, index and conflict index of its lowest wake-up and of
its rotating pick, so that no priority chain or select spans all 128 contexts.
The grant clears the pending bit of the context in every source.

The group pick and the wake-up flag, which reaches every group, settle late in
the cycle, so they only steer the last selects. The pick is formed twice, once
from the lowest wake-up and once from the queue head, the rotating pick or the
arriving event, and the wake-up flag chooses between the two. The next group
flags follow the next state of the pending bits, but each group forms them four
times from its pending bits and the arriving events: with no take in the group,
and with the take of its wake-up, of its rotating pick or of the queue head.
The takes of the cycle then select one of the four.

The settings the pipeline uses (table bases and index masks, backoff,
``ERROR_BUDGET``, ``LIFETIME``, the flush generation of each table) are
registered at the unit's edge, so a change reaches an admission two cycles
later, and every setting but the index mask reaches requests in flight one
cycle later.

The bucket index, hash AND (2^geometry - 1), is formed at admission and
written with the admission fields, so every bucket read of a request uses one
geometry: the first, the restarts after a failed attempt or an error, the read
of a released follower, the read after a stale cached attempt and the reads
of the locked path. A batch key takes the GEOMETRY of its batch's descriptor
snapshot from ``admit.geom``, which is older than the live one when software
wrote the table while the batch waited for contexts. Any other request takes
its table's registered index mask in its admission cycle. A GEOMETRY write
therefore never moves the bucket of a request in flight. The base is not part
of the snapshot and is read live in S1, where only the add to the base is
left.

The lifetime limit of a request is kept as a deadline, the stamp of
``ukv_lock`` at admission plus ``LIFETIME``, which is written with the
admission fields. The stamp and ``LIFETIME`` + 2 are registered at the edge
and added in the cycle before the admission, so the sum is taken from
registers. S1 compares the deadline with the stamp of its own cycle by the
wrapping 32-bit difference and S2 gets the result as a registered late flag.
The lock unit compares by the same rule (late when deadline - stamp is
negative), because every lock command carries the deadline. A decision on a
late request ends it instead of taking its next step, as the table of
lifetime decisions below shows.

.. list-table:: Context phases
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Waiting for
   * - ``PH_IDLE``
     - Nothing, the context is free or just admitted
   * - ``PH_WAIT``
     - A wake-up, the context is in a conflict chain
   * - ``PH_BUCKET``
     - The verdict on a bucket read
   * - ``PH_LINE0``
     - The verdict on an unlocked first-line read
   * - ``PH_OBJECT``
     - The verdict on an optimistic object read
   * - ``PH_VERSION``
     - The verdict on the version re-read
   * - ``PH_BACKOFF``
     - Expiry on the backoff wheel, then the bucket read (after a failed
       attempt or an ``LE_CHANGED``)
   * - ``PH_ERR_WAIT``
     - Expiry on the backoff wheel after a failed read of the object, the
       version or line 0, then the object read (line 0 for a PUT or on the
       locked path) of the same candidate
   * - ``PH_ACQUIRE``
     - A lock event after ``LK_ACQUIRE``
   * - ``PH_CHECK``
     - The verdict on a read under the lock (the bucket read of a DELETE)
   * - ``PH_RELEASE``
     - ``LE_RELEASED`` after the final release
   * - ``PH_RESTART``
     - ``LE_RELEASED`` after a restart release
   * - ``PH_RETRY``
     - A lock event after ``LK_RETRY``
   * - ``PH_RESPOND``
     - The done of its response frame
   * - ``PH_HOLD``
     - A batch leader, the decision of its batch's last admission
   * - ``PH_SHARE``
     - A batch follower, the verdict on its leader's line or its release
   * - ``PH_COPY``
     - The verdict on the cache copy of a hinted GET
   * - ``PH_CACHED``
     - The verdict on the version re-read of a cached attempt

Besides the phase, a context keeps ``writer`` (a PUT, a DELETE or a GET that
reached the locked path), ``owner`` (it owns its conflict entry),
``lock_path``, ``held`` (a lock is held), ``fresh`` (no bucket read yet), the
final status to answer after a release, ``err_count`` (error restarts so
far), ``err_seen`` (a read of the request failed), ``candidate`` (a candidate
is recorded), ``expired`` (the lifetime limit decided the final release),
``charge`` (the next bucket read follows an ``LE_CHANGED``), ``lead`` (a batch
leader before the decision on its first bucket read) and ``parked`` (a
leader's bucket read or free waits for its followers).
The phase (5 bits) and flags are flops that reset clears, and the done of the
response clears them again. The hint flops are kept beside them. The admission
fields with the deadline, the admission stamp and the table's flush generation
at admission, the candidate and the release record are in RAMs.

The admission fields hold the request kind: ``is_put`` for a PUT or a DELETE,
which are both writers from admission, and ``is_delete`` and ``conditional``
from the admission's ``cond`` field. A DELETE and a conditional request own
their conflict entry and chain exactly as a PUT does, and their reads and lock
commands carry ``is_put``. The expected version is not kept here. It is
stored in the upper bits of the key record, where the validator compares it.
``conditional`` is sent with every lock command of the request.

.. list-table:: Decisions of ``ukv_ctx_decide``
   :header-rows: 1
   :widths: 18 28 54

   * - Event
     - Condition
     - Action
   * - admit
     - early status is not OK
     - Respond with that status
   * - admit
     - PUT or DELETE and the entry is owned or handing off, or GET and the
       owner's hash equals the request's
     - Append to the chain, ``CONFLICT_WAIT`` counted. The hint is not used
   * - admit
     - GET or batch key, hinted
     - ``copy.cmd`` with context, table and hash instead of the bucket read,
       phase ``PH_COPY``. The key keeps ``fresh`` and has no part in its
       batch group
   * - admit
     - otherwise
     - ``RD_BUCKET`` marked fresh. A PUT or DELETE becomes the owner
   * - ``VD_CANDIDATE``
     -
     - Record the candidate. ``RD_LINE0`` for a writer, ``RD_OBJECT``
       otherwise
   * - ``VD_ERROR``
     - restart left, lock held
     - Count the restart, ``LK_RETRY``, final status ERROR
   * - ``VD_ERROR``
     - restart left, phase ``PH_BUCKET`` (or a cached phase, which the
       validator never answers so)
     - Count the restart, backoff of the verdict's attempt count,
       ``RD_BUCKET`` at expiry
   * - ``VD_ERROR``
     - restart left, otherwise
     - Count the restart, backoff of the verdict's attempt count, the object
       read of the candidate at expiry
   * - ``VD_NOT_FOUND``, ``VD_TOO_LARGE``, ``VD_BUSY``, ``VD_ERROR``
     - lock held (``VD_ERROR``: no restart left)
     - ``LK_RELEASE`` without image, then answer NOT_FOUND, TOO_LARGE, BUSY
       or ERROR
   * - ``VD_NOT_FOUND``, ``VD_TOO_LARGE``, ``VD_BUSY``, ``VD_ERROR``
     - no lock held (``VD_ERROR``: no restart left)
     - Respond. On the locked path send ``LK_FINISH`` as well
   * - ``VD_MISMATCH``
     -
     - Respond VERSION_MISMATCH with the verdict's version. On the locked
       path (after a restart or an ``LE_CHANGED``) send ``LK_FINISH`` as
       well
   * - ``VD_OBJECT_OK``
     - phase ``PH_LINE0``
     - ``LK_ACQUIRE`` with the verdict's version
   * - ``VD_OBJECT_OK``
     - phase ``PH_COPY``
     - ``RD_VERSION`` at the verdict's line address with ``meta.cached`` set,
       phase ``PH_CACHED``. The line address is kept, but no candidate is
       recorded
   * - ``VD_OBJECT_OK``
     - otherwise
     - ``RD_VERSION``
   * - ``VD_HIT``
     - phase ``PH_CACHED``
     - Respond OK with the verdict's value length and version, without a
       fill, ``CACHE_HITS`` counted
   * - ``VD_HIT``
     - otherwise
     - Respond OK with the verdict's value length and version, and with a fill
       request under the rule of the cached attempts below
   * - ``VD_STALE``
     - cached phase
     - ``RD_BUCKET`` marked fresh at once, ``CACHE_STALE`` counted. No
       backoff, failed attempt or error restart
   * - ``VD_STALE_ERR``
     - cached phase, restart left
     - Count the restart and ``CACHE_STALE``, ``RD_BUCKET`` marked fresh at
       once
   * - ``VD_STALE_ERR``
     - cached phase, no restart left
     - ``CACHE_STALE`` counted, answer ERROR as a ``VD_ERROR`` with no
       restart left does
   * - ``VD_STALE``, ``VD_STALE_ERR``
     - any other phase
     - Undefined there, answer ERROR
   * - ``VD_RETRY``
     -
     - Backoff on the wheel, ``RD_BUCKET`` at expiry. A PUT keeps its entry
       and, after a restart, its lock slot through the backoff
   * - ``VD_FALLBACK``
     - entry owned or handing off
     - Become a writer and append, ``LOCKED_PATH`` counted
   * - ``VD_FALLBACK``
     - otherwise
     - Become writer and owner, ``LK_ACQUIRE``, ``LOCKED_PATH`` counted
   * - ``VD_CHECK_OK``
     -
     - ``LK_RELEASE`` with the new object's lines for a PUT and none for a
       GET or DELETE, final status OK. A DELETE sets ``delete_writes``, with
       ``bucket_line`` (the bucket address divided by 64) and the verdict's
       slot
   * - ``VD_CHECK_FAIL``
     - ``lock_path`` set, the lock held or the slot owned after a restart
     - ``LK_RESTART``
   * - ``VD_CHECK_FAIL``
     - otherwise, a locked GET woken by a DELETE whose first line found its
       object not live
     - ``RD_BUCKET``
   * - ``LE_GRANTED``
     -
     - Held. ``RD_LINE0`` for a PUT, ``RD_BUCKET`` of the request's bucket
       for a DELETE or ``RD_OBJECT`` for a GET, marked locked, after
       ``LK_ACQUIRE`` and ``LK_RETRY`` alike
   * - ``LE_CHANGED``
     - attempt count of the payload plus one reaches ``RETRY_BUDGET``
     - ``LK_FINISH`` and respond BUSY
   * - ``LE_CHANGED``
     - otherwise
     - Backoff of that failed attempt, then ``RD_BUCKET`` marked
       ``charge``. The slot stays owned
   * - ``LE_RELEASED``
     - phase ``PH_RESTART``
     - ``RD_BUCKET``
   * - ``LE_RELEASED``
     - otherwise
     - Respond with the final status (ERROR after ``LK_RETRY``, whose lease
       expired). OK carries the event's version v+2, and for a GET the value
       length. The chain head gets the release record (the object, the
       event's version v+2, and the deleted mark after a DELETE)
   * - ``LE_BUSY``, ``LE_ERROR``
     -
     - Respond BUSY or ERROR
   * - done
     -
     - Clear the control state and free the context
   * - expiry
     - phase ``PH_ERR_WAIT``
     - ``RD_LINE0`` for a PUT or on the locked path, ``RD_OBJECT``
       otherwise, on the recorded candidate
   * - expiry
     - otherwise
     - ``RD_BUCKET``
   * - wake
     - PUT or DELETE
     - Become the owner, ``RD_BUCKET``
   * - wake
     - locked GET, release record marked deleted
     - Become the owner, ``RD_BUCKET``. The first lines are read on the
       locked path, ``VD_OBJECT_OK`` sends ``LK_ACQUIRE`` and
       ``VD_CHECK_FAIL`` reads the bucket again
   * - wake
     - locked GET, otherwise
     - Become the owner, ``LK_ACQUIRE`` with the candidate of its
       ``VD_FALLBACK``. The version is the release record's when the record
       names the same line address and is newer by the wrapping 32-bit
       compare, and that of the ``VD_FALLBACK`` otherwise
   * - wake
     - plain GET
     - ``RD_BUCKET``, and wake the next context of the chain with the
       release record

A late request is decided by the table below instead, at a verdict, a lock
event other than ``LE_ERROR``, a backoff expiry or a wake-up. ``LE_ERROR``
keeps its own answer because ``ukv_lock`` has logged the CAS error, and
``LE_EXPIRED`` is decided here whether or not the unit has seen the
deadline pass. Admission and done are never late. The ``LE_RELEASED`` of a
final release is late only when ``expired`` is set. A release decided before
the deadline has its writes in the transmit queue already, so its
``LE_RELEASED`` answers the final status as in time, even past the deadline.

.. list-table:: Decisions of a late request
   :header-rows: 1
   :widths: 30 70

   * - Lock state after the event
     - Action
   * - held (``LE_GRANTED``, or a verdict under the lock)
     - ``LK_RELEASE`` without image, final status ERROR, ``expired`` set.
       The ``LE_RELEASED`` that follows answers ERROR
   * - slot owned without the lock (``LE_RELEASED`` of a restart,
       ``LE_CHANGED``, or a verdict or expiry after either)
     - ``LK_FINISH`` and answer ERROR
   * - none (``LE_EXPIRED`` always lands here)
     - Answer ERROR. A woken context leaves the chain and wakes the next one
       as a plain GET would

Each such answer counts ``LIFETIME_EXPIRED`` and ``RESP_ERROR``, counts in
neither ``ERR_RECOVERED`` nor ``ERR_FAILED``, and logs ``ERR_LIFETIME`` with
the object address of the candidate, or zero before the request has one, and
info zero. It gives up the conflict entry like the other final answers.

An ``LE_CHANGED`` ends a failed attempt of a conditional request: its CAS
found another even version, and the lock unit keeps the slot for the
context without the lock. The attempt's number is one more than the attempt
count of the ``VD_OBJECT_OK`` that led to the acquire. That verdict is still
the context's payload in the verdict RAM, because no read is sent between the
acquire and its lock event, so no per-context count is added. S1 compares the
count with ``RETRY_BUDGET`` less one (a budget of zero counts as one, as in the
validator), and shifts the backoff span by the count itself instead of the
count less one. The bucket read at the expiry carries ``charge``, so that the
validator adds the failed attempt to its own count before it decides. Only
that first bucket read carries it: a read that fails and is restarted does
not charge again, so the validator must count the charge even when the read
fails.

A request has restarts left while ``err_count`` is below ``ERROR_BUDGET``. The
validator's ``VD_ERROR`` carries the request's failed attempts, so the
backoff is that of the latest failed attempt, or of the first when none
failed. An error restart is not a failed attempt. The bucket read after it is
not fresh, so the validator keeps the attempt count.

A context that owns its entry gives it up with every response from the
locked path (final ``LE_RELEASED``, ``LE_BUSY``, ``LE_ERROR``, an answer at
the lifetime limit, or an answer without a lock held, such as
VERSION_MISMATCH). If the chain is not
empty, the entry enters hand-off and the chain head is woken. A release
followed by a restart keeps ownership.

Locked GETs of one hot key wait in its chain one after another, and each
would otherwise send its first CAS with a version seen before the previous
owner's release. The decision that wakes a context therefore writes its
release record: the owner's line address and the version of its
``LE_RELEASED`` (v+2) when it ends with a release, and an invalid record
when it ends otherwise. A plain GET or a late request passes its own record
on to the next waiter. S1 checks the record of a woken context against its
candidate, and a woken locked GET takes the record's version for its
``LK_ACQUIRE`` when the line addresses match and the record is newer. A host
writer that took the lock in between makes that CAS fail, which
``ukv_lock`` retries as any failed CAS.

The final release of a DELETE marks its record deleted, whatever status it
answers. A woken locked GET with a marked record does not send a CAS to its
recorded candidate, which may be the deleted object. It reads the bucket on
the locked path instead (first lines, then ``LK_ACQUIRE`` on
``VD_OBJECT_OK``), keeps its entry meanwhile and answers NOT_FOUND when the
key is gone. It has no slot yet, so such an answer sends no ``LK_FINISH``. A
plain GET passes the mark on with the rest of the record.

The conflict entry flags (owned, handoff, chain) are flops so that reset
clears them. The owner, the owner's full hash and the chain head and tail are
in a register file, and the chain links are per-context flops. The release
records are in a register file indexed by context, written in S3 by the
decision that wakes the context and read in S0. Every wake-up writes the
record before it is read, so it needs no reset.

The backoff wheel (``ukv_ctx_wheel``) has 256 slots and advances one slot per
cycle. An insertion goes to slot now + delay mod 256 with delay div 256 rounds
left. A visited slot moves its list onto a due list. The head of the due list
is taken into a check register together with its rounds and home slot, and
in the next cycle the checked context expires when its rounds are zero and
otherwise goes back to its home slot with one round less. One context
expires per cycle, and a new insertion wins over a requeue, which then waits
in the check register and holds the due list. The check register keeps the
per-context rounds and home slot reads out of the insertion path, and the
due list ends have no reset because they are read only behind the list's
busy flag. An expiry is decided d + 6 cycles after the decision that
inserted a backoff of d cycles, unless the pick delays it. The slot lists of
both candidates are read side by side and the insertion is chosen
afterwards, to keep that choice out of the slot reads in front of the link
write. The delay is span plus jitter, where span is ``BACKOFF_BASE``
shifted left by min(attempt - 1, ``BACKOFF_MAX``) and the jitter is a 32-bit
Galois LFSR ANDed with span - 1. Span and span - 1 are formed in S1 and the
jitter is added in S2. The LFSR steps once per backoff. The insertion slot is
formed on the way into S3 from the wheel position plus one, because the wheel
has moved on by the time the insertion reaches it, so no adder sits in front
of the slot reads.

``ukv_ctx`` counts ``RESP_*`` when it issues a response, ``LOCKED_PATH`` at
``VD_FALLBACK`` and ``CONFLICT_WAIT`` at each append. With the response it
counts ``ERR_RECOVERED`` when the request made an error restart and answers
another status than ERROR, ``ERR_FAILED`` when a read of the request failed
and it answers ERROR other than at its lifetime limit, whatever failed last,
and ``LIFETIME_EXPIRED`` with its error log report at the lifetime limit.
``RESP_MISMATCH`` counts the VERSION_MISMATCH answers, those at admission
included. ``CACHE_HITS`` and ``CACHE_STALE`` are counted with the decisions
that the table of decisions names. Every answer carries version 0 except OK and VERSION_MISMATCH. It
raises the in-flight increment one cycle after an admission and the
decrement with the response. The done arrives only after the frame has
left, and a host that reads ``INFLIGHT`` once it has seen the frame must not
find the request still counted.

Note these points when you test it:

- A plain GET compares its hash with the owner's hash only. During a hand-off
  the stored hash is still the former owner's, so a GET with that hash queues
  behind the chain while a GET for the key of a waiting PUT does not wait.
- A woken locked GET whose release record names another object, or which
  follows an owner that ended without a release, sends its CAS with the
  version recorded at ``VD_FALLBACK``. That version may be stale by then, and
  the CAS then returns an even value and is retried at once.
- A ``LIFETIME`` of 2\ :sup:`31` or more reads as a negative difference, so
  every request is late at its first step after admission.
- The lifetime compare runs in S1, so a command of a request that was not
  late there may leave S3 up to two cycles after its deadline. ``ukv_lock``
  applies the deadline again before a CAS is sent.
- The payload RAMs hold one message per context. A second verdict or lock
  event for a context before the first is picked would overwrite it. The
  checker asserts that a context has one command out and one pending event at
  a time.
- The checker counts per request the failed optimistic attempts (``VD_RETRY``
  and ``VD_FALLBACK``), which may not exceed the largest ``RETRY_BUDGET``
  seen since admission, the entries to the locked path (a GET's fallback or a
  PUT's first acquire, with acquires after a restart counted in the same
  entry), of which there is one at most, and the error restarts, which may not exceed
  ``ERROR_BUDGET`` and must match ``err_count``.
- The checker keeps its own deadline per request and asserts that every lock
  command carries it, that no decision past it sends a read (admission aside)
  or ``LK_ACQUIRE``, that a late decision ends the request, and that a
  request sends nothing after its lifetime ERROR. ``c_lifetime`` covers an
  answer at the limit. It also asserts that ``VD_RETRY`` and ``VD_BUSY``
  never arrive under a held lock.
- The checker records whether each ``LK_RELEASE`` was decided past its own
  deadline. The final ``LE_RELEASED`` must answer at the limit when it was,
  and with the final status otherwise (``a_lifetime_release``).
  ``c_release_in_time`` covers a release in time that ends past the deadline.
- The checker counts per table the requests admitted and not yet answered
  and compares the count with the in-flight pulses, allowing one cycle for
  the increment (``a_inflight_balance``).
- The checker asserts that only a DELETE holding its lock and checked by
  ``VD_CHECK_OK`` sends ``delete_writes``, and that such a DELETE always
  does (``a_delete_writes``, ``a_delete_release``), that a context woken by a
  marked record sends no ``LK_ACQUIRE`` before a bucket read
  (``a_deleted_no_acquire``), that exactly the first bucket read after an
  ``LE_CHANGED`` restart carries ``charge`` (``a_charge_after_changed``,
  ``a_changed_charges``), that an ``LE_CHANGED`` comes only to a conditional
  acquire whose payload is its ``VD_OBJECT_OK`` (``a_changed_acquire``), and
  that a VERSION_MISMATCH answer carries an even version and every answer
  other than OK carries version 0 (``a_mismatch_even``, ``a_version_zero``).
  ``c_mismatch``, ``c_changed_restart``, ``c_changed_busy``,
  ``c_delete_found``, ``c_delete_not_found`` and ``c_deleted_wake`` cover
  those flows.
- The checker follows the cached attempt of every request. It asserts that a
  hint comes in the cycle after its admission (``a_hint_timing``), that the
  admission decision of a hinted GET that joins no chain and answers nothing
  sends its copy request (``a_hint_used``, ``a_hint_recorded``), and that a
  copy request is the first step of a hinted GET with no command out, once
  per request, with the admitted table and hash (``a_copy_once``,
  ``a_copy_first``, ``a_copy_fields``, ``a_copy_admission``). A cached attempt
  holds no lock, entry or batch role (``a_cached_plain``), and a hinted key
  never leads or follows its group (``a_hint_not_shared``). The verdicts of a
  cached attempt are checked against the table of decisions
  (``a_cache_verdict``, ``a_cached_read``, ``a_cached_read_sent``,
  ``a_cache_once``, ``a_stale_fresh``, ``a_stale_err``, ``a_stale_read``,
  ``a_cache_hit``), and so is the fill request of every answer (``a_fill``,
  ``a_fill_fields``, ``a_fill_zero``). ``c_cache_copy``, ``c_cache_hit``,
  ``c_cache_stale``, ``c_cache_stale_err``, ``c_hint_in_chain``,
  ``c_hint_batch``, ``c_cache_late`` and ``c_fill`` cover those flows.
- ``PUT_EN`` = 0 leaves the PUT and DELETE flags and new lines out of the
  admission RAM and ties them to zero in ``ukv_ctx_decide``, so the PUT and
  DELETE branches fold away. ``TABLES`` = 1 keeps one table descriptor and names table 0 in every
  command, but the table of a request is still kept for the in-flight count.

Multi-GET batches
~~~~~~~~~~~~~~~~~

The keys of a batch are admitted on consecutive admissions in index order, and
admissions are decided in arrival order, so the keys of one batch reach S2 one
after another with no key of another batch in between. S2 keeps, for the batch
being decided, the leader of each group in an 8-entry table indexed by
``batch.group``, which the key of index 0 clears. A batch key that answers at
admission, joins a conflict chain or uses a cache hint has no part in
sharing. A chained key reads its own bucket when woken, and a hinted key reads
its own bucket when its cached attempt turns stale. The first other key of a
group becomes its leader, and the group's later keys become its followers.

A leader that is not its batch's last key is held in ``PH_HOLD`` without a
read. The decision of the last key's admission starts every held leader, so
the set of followers is final before any line, refusal or error reaches a
leader. A follower waits in ``PH_SHARE`` with no read of its own and keeps
``fresh``.

.. list-table:: Share events (source ``SRC_SHARE``)
   :header-rows: 1
   :widths: 22 78

   * - Context state
     - Action
   * - ``PH_HOLD`` (held leader)
     - ``RD_BUCKET`` marked fresh
   * - ``PH_SHARE`` (released follower)
     - Decided as a ``VD_ERROR`` on a bucket read with attempt count 0,
       which gives an error restart, backoff and ``RD_BUCKET`` at expiry, or
       ERROR when no restart is left
   * - ``parked``, phase ``PH_RESPOND``
     - Free the context
   * - ``parked``, otherwise
     - ``RD_BUCKET``

A share event is late like a verdict, except the one that frees a context.
The decision on a leader's first bucket read (its verdict, or its end at the
lifetime limit before the verdict) shares the line when the verdict is
``VD_CANDIDATE`` or ``VD_NOT_FOUND``. Every follower of the leader is then due
for a replay. On any other end of that read, every follower is released at
once and the leader's count drops to zero. A follower's decision on its
replayed verdict is decided as a bucket verdict, clears ``fresh`` and takes
one from its leader's count. While the count is not zero, a decision of the
leader that would send ``RD_BUCKET`` or free the context parks instead. When
the count reaches zero, a parked leader gets a share event.

``ukv_ctx_share`` keeps this bookkeeping. The decisions of S3 reach it, and it
sets pending share events in ``ukv_ctx_events``, several in a cycle. Share
events are never taken directly, and they join the rotation with the other
verdicts. A follower's replayed verdict and its leader's events are on two
contexts and may be on two conflict entries, so the entry interlock does not
order them. The S1 lookup of a leader's count therefore subtracts the
decrements of follower decisions in S2 and S3 and of the cycle after S3, and
it reads zero after a release in the cycle after S3. Because no follower
joins after its leader's first read, the count only falls while a leader can
park, and the lookup is exact.

.. list-table:: Ports of ``ukv_ctx_share``
   :header-rows: 1
   :widths: 28 14 58

   * - Port
     - Type
     - Meaning
   * - ``CONTEXTS``
     - parameter
     - Number of contexts (128 in ``ukv_ctx``). ``CW`` is its log2, and a
       count has 3 bits
   * - ``follow_valid``, ``follow_ctx``, ``follow_leader``
     - in
     - A follower's admission was decided, with its leader
   * - ``hold_valid``, ``hold_ctx``
     - in
     - A leader's admission was decided and its read held
   * - ``start_valid``
     - in
     - A batch's last admission was decided, which starts every held leader
   * - ``first_valid``, ``first_leader``, ``first_good``
     - in
     - A leader's first bucket read was decided, good or not
   * - ``taken_valid``, ``taken_ctx``
     - in
     - A follower decided its replayed verdict
   * - ``park_valid``, ``park_ctx``
     - in
     - A leader parked a bucket read or its free
   * - ``event_set``
     - out, ``CONTEXTS`` bits
     - Contexts whose share event becomes pending in the next cycle
   * - ``busy``
     - out, ``CONTEXTS`` bits
     - Leaders whose count is not zero
   * - ``lookup_ctx``, ``ahead_valid``, ``ahead_ctx``, ``lookup_busy``
     - in, in, in, out
     - Count lookup for the event in S1, with the follower decision in S2
   * - ``replay_load``, ``replay_load_ctx``
     - out
     - The replay output loads the follower in the next cycle, so its
       signature is read now
   * - ``replay_valid``, ``replay_follower``, ``replay_leader``,
       ``replay_ready``
     - out, out, out, in
     - Replay handshake, registered
   * - ``held``, ``waiting``, ``replay_pend``, ``parked``
     - out, ``CONTEXTS`` bits
     - Held leaders, followers waiting for their leader's first line,
       followers due for a replay and parked leaders
   * - ``count``, ``leader_of``
     - out, per context
     - Followers of each leader not yet served, and the leader of each
       follower

The replay picker takes the lowest due follower in groups of 8 and registers
its pick. The leader lookup and the signature read follow the pick register,
so the replay leaves two cycles after the follower becomes due at the
earliest. Its meta is that of a GET's first bucket read, with ``fresh`` set,
``locked``, ``is_put`` and ``charge`` clear, and the follower's own signature.

Batch keys raise no in-flight increment, because ``ukv_rx`` counts them from
the batch's descriptor snapshot. Every answer still raises the decrement.

The checker follows every follower from its admission to its line or its
release and asserts that:

- a follower count never takes an eighth follower or a decrement at zero
  (``a_share_count_range``, ``a_share_count_negative``), and a leader with a
  follower that has not taken the line or been released is busy
  (``a_share_busy``)
- a leader is never freed while a follower of it waits
  (``a_leader_free_waiting``), and no follower is freed before it took a line
  or was released (``a_follower_ends``)
- each follower takes exactly one replayed line or one release
  (``a_follower_taken_once``, ``a_follower_release_once``)
- a replay goes only to a follower of its leader whose line was shared and not
  yet replayed, with the meta above (``a_replay_follower``, ``a_replay_meta``)
- a replay stays valid and unchanged until it is taken (``a_replay_stable``)
- no batch key that waits in no chain and uses no hint sends a bucket read or
  gets a replay before the decision of its batch's last admission
  (``a_batch_hold``). A hinted key may read its bucket earlier, because no
  other key shares that read

The in-flight balance counts batch keys at their admission in place of
``ukv_rx``, and the error restart count includes the releases.
``c_replay``, ``c_replay_stall``, ``c_release`` and ``c_park`` cover the
flows.

Cached attempts
~~~~~~~~~~~~~~~

A GET or batch key whose object ``ukv_cache`` holds is answered from the copy
after one version read. The cache hints the admission in the next cycle, and
the admission decision sends ``copy.cmd`` from S3 in place of the bucket
read. ``ukv_cache`` writes the copied lines into the context's region and
presents line 0 to ``ukv_val``, whose verdict on the copy is
``VD_OBJECT_OK`` or ``VD_STALE``. On ``VD_OBJECT_OK`` the context sends
``RD_VERSION`` at the verdict's line address with ``meta.cached`` set, and the
verdict on that re-read is ``VD_HIT``, ``VD_STALE`` or ``VD_STALE_ERR``. The
table of decisions gives the action on each.

Only a GET or batch key with early status OK that joins no conflict chain
uses its hint, and only at its admission, so a request makes one cached
attempt at most. A key that waits in a chain reads its bucket when woken and
never copies. A hinted PUT or DELETE ignores the hint. A stale attempt goes
on to the bucket read marked fresh, as a request that never had a hint, and a
cached attempt records no candidate, so a lifetime answer during one logs
address zero. A late cached attempt is decided by the table of lifetime
decisions and counts neither ``CACHE_HITS`` nor ``CACHE_STALE``.

.. list-table:: Cache ports of ``ukv_ctx``
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Meaning
   * - ``hint.valid``, ``hint.hint_ctx``
     - in
     - The admission of the previous cycle has a valid cache entry
   * - ``copy.valid``, ``copy.cmd``
     - out
     - Copy request of a hinted key: context, table and hash. There is no
       ready, because the cache queues one request per context
   * - ``resp.resp.fill``
     - out
     - Fill request of a clean answer, zero on every other answer

An answer carries a fill request when it is decided by a ``VD_HIT`` with
``clean`` set in phase ``PH_VERSION`` (not a cached attempt), for a GET or
batch key that is not a writer, with a value length of 1 to 216 bytes (the
value ends within line 3) and a slot of 1 to 4 lines. The fields are
taken as follows.

.. list-table:: Fill request
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``table_id``, ``hash``
     - The request's table (table 0 in a one-table build) and hash
   * - ``line_addr``, ``slot_lines``
     - The verdict's line address and lines
   * - ``stamp``
     - The stamp of ``ukv_lock`` in the admission cycle
   * - ``flush_gen``
     - The table's flush generation at admission, from the registered
       settings

The admission stamp and flush generation are written into the admission field
RAM with the deadline (48 more bits). The generation is selected by the
admission's table from the registered settings, so a flush in the admission's
own cycle leaves the fill with the older generation, and the cache drops it.
An older generation can only drop a fill, never commit a stale one.

The new decisions sit in ``ukv_ctx_decide`` in S2, and the stages keep their
depth. The value length and slot size compares of the fill run beside the
verdict decode, and the copy request is a field of the S3 register, as the
read command is.

Note these points when you test it:

- ``VD_STALE`` and ``VD_STALE_ERR`` outside a cached attempt are undefined
  there and answer ERROR, as the codes above ``VD_STALE_ERR`` do.
- A hinted batch key that turns stale may read its bucket before its batch's
  last key is decided, and its bucket read is never shared.
- The unit tests of the cached attempt play the cache in the testbench: it
  raises the hint one cycle after a hinted admission and answers copy
  requests with verdicts of the test's choice.

ukv_val
-------

``ukv_val`` receives line 0 of every read and one done message per command
from ``ukv_rd``. It keeps the bucket line of each context as its candidate
list and the results of line 0 until the command is done, and sends one
verdict per done message, one per replay and one per copy message.

Replays from ``ukv_ctx`` and copy messages from ``ukv_cache`` share the input
cycles in which ``rdval.valid`` is low, so the read engine never waits for
either of them. Each ready is high only in a cycle that takes its message.
The readies are low in reset and in the first cycle after it, and the spare
input cycles start in the second cycle after reset. When a replay and a copy
both wait, the one that was not taken last goes first, so a stream of either
cannot starve the other.

A replay on ``ukv_replay_if`` decides the stored bucket line of a leader
context for a follower context with the follower's signature and meta. From
P3 on it is a bucket line of the follower with status ``RS_OK`` and its done,
except that P4 reads the leader's entry of the candidate RAM and P5 writes
that line to the follower's entry and matches the follower's signature
against it. Its verdict leaves six cycles after it was taken, like that of a
done message, and ``BUCKET_SHARED`` is counted with it.

A copy message on ``ukv_cacheval_if`` tells the outcome of a cache copy for a
context. From P3 on it is line 0 and done of an unlocked object read, with
no line when nothing was copied. Its line is judged against the slot size and
copied line count of the message instead of the current candidate, and P5
also writes the message's line address, slot size and fill stamp to the line
results with a cached flag, for the version re-read that follows. Its
verdict leaves six cycles after it was taken. A version re-read that
``ukv_ctx`` marks ``meta.cached`` is decided against these results, as the
tables below give.

.. list-table:: Validator pipeline
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - in
     - The message from ``ukv_rd``, not registered. Requests the key record
       for line messages other than ``RD_VERSION`` and for a copy with its
       line, and takes a replay or a copy when no message is present. The
       copy's line has an input register of its own, which keeps 512 sinks
       off ``rdval.valid``
   * - P3
     - Input register, samples the lock stamp, and turns a replay into a
       bucket line of the follower and a copy into line 0 and done of an
       object read. Splits the object header,
       compares the key field in eight 32-bit chunks and the key length as
       the key record leaves the RAM, checks value length at most 472, 40 plus
       value length within the slot size (the message's slot size for a
       copy), and the new PUT object within the slot size. Compares the first
       version s with the expected version e of the key record, and selects
       the line address of the lock that the context holds
   * - P4
     - Slot match over the eight slots (signature equal, size 1 to 8), and
       the line address of each slot against the held line address. Reads
       the line results and the current candidate index, the candidate RAM
       for a done message (the leader's entry for a replay), and decodes the
       merge selects of P5. Picks the version a conditional first line
       reports and its mismatch bit. Checks a copy's value length against
       zero and its line count against the copied lines
   * - P5
     - Merges the message into the line results with a one-cycle write
       bypass. Line 0 of an object or first line sets v1, stamp, value
       length, key match, sane, live, fits and mismatch. A version read sets
       v2. Only a line with status ``RS_OK`` is written back. Writes a bucket
       line with status ``RS_OK`` to the candidate RAM (for a replay, the
       leader's line to the follower's entry), takes the candidates of a
       bucket line from the line itself and matches a replay's signature
       against the leader's line. Selects the current candidate, or the
       object of the line results for a copy and a cached re-read, and
       prepares v1 and the compared version for the record match. Merges a
       copy's line address, slot size, fill stamp and cached flag, and
       subtracts the fill stamp from the stamp of the message
   * - P6
     - Picks the lowest remaining candidate and the lowest slot that links
       the held object, matches the 16 lock records and marks the read good
       when its status is ``RS_OK`` and a line arrived. Adds 1 and 2 to v1,
       and compares the age of the copy with ``LIFETIME``
   * - P7
     - Decides the verdict in ``ukv_val_decide``, updates the attempt count,
       remaining mask and current candidate
   * - out
     - Verdict register, ``ATTEMPT_FAIL``, ``KEY_MISMATCH`` and
       ``BUCKET_SHARED`` pulses

.. list-table:: Verdicts on a done message
   :header-rows: 1
   :widths: 20 44 36

   * - Command
     - Outcome
     - Verdict
   * - any
     - status not ``RS_OK`` (``RS_CPL_ERROR``, ``RS_TIMEOUT``,
       ``RS_MALFORMED`` or ``RS_REFUSED``), or no line arrived
     - ``VD_ERROR`` with the context and attempt count only
   * - ``RD_BUCKET``
     - a candidate remains
     - ``VD_CANDIDATE`` with the lowest one
   * - ``RD_BUCKET``
     - no candidate
     - ``VD_NOT_FOUND``
   * - ``RD_BUCKET`` locked
     - a slot links the held object, or none does
     - ``VD_CHECK_OK`` with the lowest such slot, or ``VD_CHECK_FAIL``
   * - ``RD_OBJECT`` locked
     - key match and sane, or not
     - ``VD_CHECK_OK`` or ``VD_CHECK_FAIL``
   * - ``RD_OBJECT``
     - key mismatch
     - next candidate or ``VD_NOT_FOUND``, ``KEY_MISMATCH`` counted
   * - ``RD_OBJECT``
     - not sane, or v1 odd and no record excuses it
     - failed attempt, so no version re-read follows
   * - ``RD_OBJECT``
     - otherwise
     - ``VD_OBJECT_OK`` with v1
   * - ``RD_VERSION``
     - a record excuses v1 and v2
     - ``VD_HIT`` with the record's version + 2
   * - ``RD_VERSION``
     - v2 equals v1 and v1 is even, no record excuses them
     - ``VD_HIT`` with v1, clean
   * - ``RD_VERSION``
     - otherwise
     - failed attempt
   * - ``RD_VERSION`` cached
     - status not ``RS_OK``, or no line arrived
     - ``VD_STALE_ERR`` with the context and attempt count only
   * - ``RD_VERSION`` cached
     - versions pass as for ``RD_VERSION``, the line results hold a copy,
       and the age of the copy is below ``LIFETIME``
     - ``VD_HIT`` with v1, or the record's version + 2
   * - ``RD_VERSION`` cached
     - otherwise
     - ``VD_STALE``
   * - ``RD_LINE0`` locked
     - key match and live, or not
     - ``VD_CHECK_OK`` or ``VD_CHECK_FAIL``
   * - ``RD_LINE0``
     - key mismatch
     - next candidate or ``VD_NOT_FOUND``, ``KEY_MISMATCH`` counted
   * - ``RD_LINE0``
     - PUT, not live
     - failed attempt
   * - ``RD_LINE0``
     - GET on the locked path, not live
     - ``VD_CHECK_FAIL``
   * - ``RD_LINE0``
     - PUT whose new object exceeds the slot size
     - ``VD_TOO_LARGE``
   * - ``RD_LINE0``
     - conditional, s even and s differs from e
     - ``VD_MISMATCH`` with s
   * - ``RD_LINE0``
     - conditional, s even and equal to e, or s odd
     - ``VD_OBJECT_OK`` with s, or with e when s is odd
   * - ``RD_LINE0``
     - otherwise
     - ``VD_OBJECT_OK`` with v1 made even

.. list-table:: Verdicts on a copy message
   :header-rows: 1
   :widths: 64 36

   * - Outcome
     - Verdict
   * - nothing copied
     - ``VD_STALE``
   * - key match, live, v1 even, value length 1 to 472, 40 plus value
       length within the slot size, and the lines from line 0 to the value's
       last line equal to the copied lines
     - ``VD_OBJECT_OK`` with the message's line address and slot size, v1
       and the value length
   * - otherwise
     - ``VD_STALE``

A failed attempt increments the attempt count and pulses ``ATTEMPT_FAIL``.
It gives ``VD_RETRY`` until the count reaches ``RETRY_BUDGET``, and then
``VD_FALLBACK`` for a GET and ``VD_BUSY`` for a PUT. A PUT never falls back,
because its next step is the lock in any case. The fallback version is v2
made even when a version re-read returned, and v1 made even otherwise. Made
even means one more than the version when it is odd. A fresh bucket read resets the count, and
``ukv_ctx`` does not mark the bucket read after ``VD_RETRY`` fresh.

A failed read decides nothing. Its ``VD_ERROR`` carries zero candidate,
version and value length, no record is matched for it, and neither counter
moves. Its lines do not reach the candidate RAM, the remaining mask or the
line results, so the next read of the same command kind finds the state of the
last good read. The attempt count is kept, because an error restart is not a
failed attempt. Note that a bucket read marked fresh still resets the count,
so ``ukv_ctx`` must not mark the bucket read of an error restart fresh.

A DELETE's first-line read is decided as a PUT's, except that it is never
too large. The key record that ``ukv_ctx`` returns for a first line carries
the request's condition (``cond_t``) above the key in builds with PUT. A
conditional request with first version s and expected version e goes on
to its CAS with s when s equals e, and with e when s is odd, because an odd
s means that a host writer holds the lock. Any other even s answers
``VD_MISMATCH`` with s, which is not a failed attempt. The compare is plain
equality, and no lock record takes part in it. Note that e is never odd
here, since ``ukv_rx`` answers a conditional request with an odd e at once.

A DELETE reads its bucket again once it holds the lock, as an
``RD_BUCKET`` marked locked. Its line is searched for a slot whose line
address (bits 63:20) equals the line address of the lock that the context
holds, which ``ukv_lock`` gives in ``lockrec.hold`` (valid, context and line
address per lock slot). The signature and size of the slot are not looked
at. The stored candidate is never used for this search, because host
software may have linked another object into the candidate's slot after the
candidate was read. The locked bucket line is not written to the candidate
RAM, and the remaining mask, current candidate, attempt count and line
results are left as they were, so that a restart goes on from the state
before the lock. ``ukv_rd`` sends the line of a one-line read together with
its done message, and only that line is searched. A failed locked bucket
read answers ``VD_ERROR``.

A bucket read marked charge follows a conditional CAS that found another
even version. The validator adds one failed attempt to the count before it
decides the read, without an ``ATTEMPT_FAIL`` pulse, since ``ukv_lock``
counts that CAS. A later failed attempt that reaches ``RETRY_BUDGET`` then
gives ``VD_BUSY`` to the writer as usual.

A ``VD_HIT`` that a lock record excused reports the version that the
record's release writes (version + 2), because the engine's own read-only
lock changes no data. When several records excuse the attempt, the newest
one is taken. A hit record lies 0 to 2 below v1, so its version + 2 is
v1 + 2 less that distance. P6 registers v1 + 1, v1 + 2 and the distance to
each record, and P7 only selects, so no adder follows the record match.

A copy and a cached re-read are never failed attempts. They pulse neither
``ATTEMPT_FAIL`` nor ``KEY_MISMATCH``, and their verdicts carry the stored
attempt count unchanged, because the bucket read that follows a stale verdict
is fresh. A ``VD_STALE`` or ``VD_STALE_ERR`` verdict carries zero line
address, lines, version and value length. Note that a record never excuses an
odd v1 of a copy.

The age of a copy is the stamp sampled at P3 of the re-read's done message
less the fill stamp of the copy message, as an unsigned 32-bit difference,
and the re-read hits only when the age is below ``LIFETIME``. P5 registers
the difference and P6 the compare, to keep both 32-bit carry chains out of
the loaded stages. The fill stamp is taken from the line result RAM without
the write bypass, because only a copy writes it and the next message of the
context comes at least six cycles later. The record match of a cached re-read uses the line address
of the copy and, as line 0 stamp, the stamp at which the copy message entered
P3. That stamp is no earlier than the filling read of line 0, so a record
released between the fill and the copy excuses nothing.

``verdict.clean`` is set only on a ``VD_HIT`` of an unlocked, uncached
``RD_VERSION`` whose v1 and v2 are equal and even with no record excusing
them. ``ukv_ctx`` fills the cache only from such a hit.

In a build without PUT, the new-object size check, the conditional check,
the locked bucket search, the charge, ``VD_TOO_LARGE``, ``VD_MISMATCH`` and
the locked first-line check are left out. The unlocked first-line read
stays, because a GET on the locked path uses it to find its candidate
again. The version report of ``VD_HIT`` is a GET rule and stays.

A lock record excuses a version when it is valid, its object is the current
candidate, both v1 and the compared version lie in v to v+2 of the record
(unsigned wrapping distance below 3), and either the record is not released or
the line 0 stamp is older than the release stamp by the wrapping 32-bit
compare. ``ukv_lock`` clears a released record when the top two stamp bits
have advanced by two since its release, which is 2\ :sup:`30` to
2\ :sup:`31` cycles later, so the wrapping compare never sees it again.

The record match is built so that no carry chain starts at the record ports.
The distance test subtracts only the two low bits. Their borrow selects
whether bits 31:2 of the record version must equal bits 31:2 of v1 (or of the
compared version) or those bits less one, and P5 registers both. The released
flag and release stamp of every record are sampled one cycle before the match,
so the stamp compare starts at a register. A release that is not yet sampled
is taken as not released, which is what the stamps give, because line 0
arrived at least three cycles before the match. A record slot that is taken
again keeps its old release for that one cycle, which can only withhold an
excuse.

The stages are named after the signal prefixes in the RTL, and the submodules
keep the prefixes of the stages they work in. A verdict leaves six cycles after
its done message arrives, or after its replay or copy message is taken. A copy
message waits only while ``rdval.valid`` is high or a replay has its turn.

``ukv_val`` has no queue. It takes one message per cycle, and its per-context
state is written before the next command of the context can arrive.

The validator is contained in ``rtl/val/``. Every pipeline register other than
those of the input stage and the DELETE search is placed in ``ukv_val``.

.. list-table:: Validator files
   :header-rows: 1
   :widths: 24 76

   * - File
     - Content
   * - ``ukv_val.sv``
     - Pipeline after the input registers, candidate and line result RAMs
       (the line results are 191 bits wide, three register-file macros),
       slot and record match, per-context state, verdict register
   * - ``ukv_val_input.sv``
     - ``ukv_val_input``, the spare input arbitration, the key record
       request and the P3 input registers, which turn a replay or a copy into
       a message of the pipeline
   * - ``ukv_val_search.sv``
     - ``ukv_val_search``, the search of a DELETE's locked bucket line for
       the held object from P3 to P7, with its own registers. It is
       instantiated only in builds with PUT
   * - ``ukv_val_decide.sv``
     - ``ukv_val_decide``, the combinational verdict of P7, which also gives
       the step that updates the remaining mask, current candidate and
       attempt count
   * - ``ukv_val_pkg.sv``
     - Line result, candidate, message and step types shared by the modules
   * - ``ukv_val_chk.sv``
     - Checker bound into ``ukv_val``

ukv_lock
--------

``ukv_lock`` runs the locks of the engine in 16 slots, one per locked
operation. A slot is allocated by the first ``LK_ACQUIRE`` of a context and
stays with the context across restarts until the operation ends.

Commands are registered and matched against the owners of all slots. A command
for an owned slot goes to that slot. A first ``LK_ACQUIRE`` goes into a
128-entry acquire queue, which is popped into the lowest free slot. A command
that finds no owned slot and is not an acquire is dropped. One release
register toward ``ukv_wr``, one event register toward ``ukv_ctx`` and one
error register toward ``ukv_csr`` are each filled by a round-robin pick over
the slots that request them. The CAS takes two registers: a pick register
holds the slot chosen by the round-robin pick, and the CAS register is built
from that slot one cycle later. The picked slot waits in ``SLOT_CAS_OUT``
with its fields unchanged, so the pick stays out of the data select.

The CAS is built from the slot: address {line address, 0}, ``len`` 2,
``first_be`` and ``last_be`` 0xF, tag {11, generation, slot}, the table's
requester ID and IDO enable, compare value v in lanes 0 to 3 and swap value
v+1 in lanes 4 to 7. Its completion is registered, matched to a slot in
``SLOT_CAS_WAIT`` with the same generation, and the value in lanes 0 to 3 is
compared with v. A completion that does not match is counted as
``CPL_STALE``. Only the first beat of a completion is read. The old value r
and r + 1 are registered together at the completion input, so the retry value
reaches the slots without an adder behind the compare.

A matched completion with status SC is malformed unless it is a CplD with
``len`` 1, ``byte_count`` 4 and ``lower_addr`` equal to {line address bit 0,
000000}. The check runs on the registered header, and the lower address bit
is selected from the matched slot. A malformed completion is passed to the
slot as an error status and is counted as ``CPL_MALFORMED`` instead of
``CPL_ERROR``. The status is tested first because an error completion is
normally a Cpl without data.

The completion timer of a slot starts from the send notice on ``sent``, not
from ``ukv_txq``, so a CAS held back for non-posted credits never times out.
The notice is registered on entry. A notice with bits 9:8 equal to 11 whose
slot waits in ``SLOT_CAS_WAIT`` with the same generation and no notice yet
sets the slot's sent flag and loads the timer with ``CPL_TIMEOUT``. The slot
times out only with the flag set, and leaves ``SLOT_CAS_WAIT`` two cycles
more than ``CPL_TIMEOUT`` after the link core took the CAS.

.. list-table:: Lock slot states
   :header-rows: 1
   :widths: 22 78

   * - State
     - Behaviour
   * - ``SLOT_FREE``
     - Takes an allocation with context, table, object, version v and
       deadline
   * - ``SLOT_CAS_REQ``
     - Requests the CAS register. Past the deadline sends ``LE_EXPIRED``, and
       at lease expiry ``LE_BUSY``
   * - ``SLOT_CAS_OUT``
     - Waits for ``ukv_txq`` to take the CAS and clears the sent flag. The
       first accepted CAS starts the lease. Past the deadline the CAS is
       dropped and the slot sends ``LE_EXPIRED``
   * - ``SLOT_CAS_WAIT``
     - Old value equal to v sets the lock record (valid only for a GET) and
       the held record, and sends ``LE_GRANTED``, or after lease expiry
       writes a release and sends ``LE_BUSY``. An even old value r retries at
       once with v = r, or for a conditional CAS sends ``LE_CHANGED`` with r
       and keeps the slot as in ``SLOT_OWNED``. An odd r backs off and retries
       with v = r + 1, or with the same v for a conditional CAS, unless the
       lease has expired (``LE_BUSY``). An error status, a malformed completion or a timeout
       after the send notice changes the generation, sends ``LE_ERROR``, logs
       ``CAS_STATUS`` (error status or malformed) or ``CAS_TIMEOUT`` and never
       releases. A discard notice changes the generation and sends
       ``LE_EXPIRED``
   * - ``SLOT_BACKOFF_CALC``, ``SLOT_BACKOFF``
     - Waits for the two-stage backoff computation and then for the delay.
       The deadline sends ``LE_EXPIRED``, and lease expiry ``LE_BUSY``
   * - ``SLOT_HELD``
     - Takes ``LK_RELEASE`` (with the DELETE writes when ``delete_writes`` is
       set, else with the image when the operation is a PUT and lines are
       given), ``LK_RESTART``, ``LK_FINISH`` or ``LK_RETRY``.
       ``LK_RETRY`` sends ``LE_GRANTED`` with the same version while the lease
       runs. After expiry it writes the final release of v+2 without an
       image, sends ``LE_RELEASED`` and frees the slot
   * - ``SLOT_WR_REQ``, ``SLOT_WR_WAIT``
     - Sends the write command with release version v+2 and the deadline,
       stamps the record as released, and waits for the done from ``ukv_wr``.
       A final release sends ``LE_RELEASED``, or ``LE_EXPIRED`` when
       ``ukv_wr`` skipped the image or the DELETE writes. A restart sends ``LE_RELEASED`` and keeps
       the slot, or ``LE_BUSY`` and frees it when the lease has expired
   * - ``SLOT_OWNED``
     - Lock given back after a restart, or not taken by a conditional CAS
       (``LE_CHANGED``). ``LK_ACQUIRE`` sends a new CAS with
       the new object and version, and clears the odd-result count when the
       line address changes. It sends ``LE_EXPIRED`` past the deadline, or
       ``LE_BUSY`` when the lease has expired. ``LK_RESTART`` sends
       ``LE_RELEASED`` without a write and keeps the slot, or ``LE_BUSY`` and
       frees it when the lease has expired. ``LK_FINISH`` frees the slot
       without an event
   * - ``SLOT_EVENT``
     - Waits for the event register, then moves on
   * - ``SLOT_QUARANTINE``
     - After an error the generation has changed, and the slot stays out of
       use for one more completion timeout

The lease counts ``LEASE`` cycles from the first accepted CAS. Once
``LE_GRANTED`` has been sent, the operation runs to its release, and the lease
only decides whether a restart may continue and whether a CAS still in flight
at expiry is answered with a release and ``LE_BUSY``. The backoff after an odd CAS result uses the same formula
as the optimistic path, with its own LFSR. Its attempt is one more than the
slot's four-bit count of odd results on the object. The count stops at 15,
and the attempt then reads 0 in four bits, which the backoff stage takes as
16 because it subtracts one in four bits before the ``BACKOFF_MAX`` limit.
Every value of ``BACKOFF_MAX`` up to 15 is therefore reached and held. The
count is cleared at the allocation and by an ``LK_ACQUIRE`` whose line
address differs from the slot's. An acquire of the same object, after a
restart or ``LE_CHANGED``, counts on.

A conditional acquire (``cmd.conditional``) keeps its compare value at
``cmd.version`` for the whole CAS loop. An odd old value is a host writer's
lock, so the slot backs off by the same rule as an unconditional CAS and sends
the same compare value again. An even old value r that differs from v ends the
loop with ``LE_CHANGED`` and version r, because the object may have been
deleted or moved since the validator's sample. The slot stays with the
context without the lock, exactly as after a restart. The lease keeps running
from the first CAS, the next ``LK_ACQUIRE`` of the context goes to this slot
with a new compare value, and ``LK_FINISH`` frees it. Lease expiry, the
deadline, error status, timeouts, discards and quarantine act on a
conditional CAS as on any other. ``is_put`` is set for a PUT and for a
DELETE, so neither leaves a read-only record.

Each slot publishes the object of the lock it holds on ``lockrec.hold``,
which ``ukv_val`` reads to find the bucket slot of a DELETE. The record is
driven from registers.

.. list-table:: Held lock record of a slot (``lock_hold_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``valid``
     - Set at the grant, also a grant after lease expiry. Cleared when the
       slot's release command (final, restart or expired) is loaded into the
       release register, or by ``LK_FINISH`` under the lock
   * - ``ctx``
     - Context that owns the slot
   * - ``line_addr``
     - Object line address taken at the acquire

An ``LK_RELEASE`` with ``delete_writes`` stores ``bucket_line`` and ``slot``
in the slot and sends a write command with ``with_delete`` set,
``with_image`` clear, the bucket line and slot, release version v+2 and the
deadline. ``ukv_wr`` then sends the slot clear and the flags write ahead of the
release. A release without ``delete_writes`` and without image lines is the
bare release. A restart never carries the DELETE writes.

``ukv_ctx`` sends ``LK_RETRY`` after a failed read under the held lock, and
the checker asserts that it reaches only a slot in ``SLOT_HELD``. A CAS error
or timeout is handled as before, with ``LE_ERROR`` and no release.

Each slot keeps the deadline of its request from the allocation. A later
``LK_ACQUIRE`` after a restart carries the same deadline, and the checker
asserts this. The slot is overdue when the deadline minus the stamp is
negative as a 32-bit number. The flag is registered from a compare with the
next stamp, so it is exact in every cycle but the one after the allocation,
where it reads zero. It stays set until the next allocation, so that a
request held for more than 2\ :sup:`31` cycles cannot turn back.

An overdue slot never hands a CAS to ``ukv_txq``. It requests no CAS, and in
``SLOT_CAS_OUT`` it gives up the CAS that waits in the pick register or the
CAS register. Both registers drop it in the same cycle, from their own copy
of the slot's flag, and the CAS register withdraws its valid. A slot raises
its cancel bit toward ``ukv_txq`` while it is overdue in ``SLOT_CAS_OUT``, or
in ``SLOT_CAS_WAIT`` before the send notice of its CAS. The transmit queue
removes a waiting CAS of a cancelled slot and returns its tag on the discard
notice, which is registered on entry and matched like a send notice. A CAS
that the transmit queue has already handed to its sequencer is sent, and the
slot then waits for its completion as usual.

Every ``LE_EXPIRED`` frees the slot, because no lock is held at that point.
The deadline takes precedence over the lease where both apply. A slot
that the transmit queue discards needs no quarantine, because the CAS never
reached the link, and no completion or send notice follows. The generation
still changes, so that a completion with the old tag would be stale. Only the
decisions named above use the deadline. A grant that arrives past the
deadline is sent as ``LE_GRANTED``, and ``ukv_ctx`` then releases the lock.
The slot checker asserts that ``LE_EXPIRED`` comes only from these decisions
and only past the deadline, that no CAS is taken past it, and that a discard
reaches only a slot with its cancel bit set. Its cover points are a CAS
refused (``c_refused``, ``c_refused_acquire``), dropped from the CAS
registers (``c_dropped``) and discarded (``c_discarded``), and an image
skipped (``c_image_skipped``).

The slot checker also asserts that a conditional slot keeps the compare value
of its acquire in every state of the CAS loop, that ``LE_CHANGED`` follows
only a conditional completion with an even old value other than v and carries
that value, that the held record is valid only from the grant until the
release command leaves and names the owner and the acquired object, and that
a release never carries both the image and the DELETE writes. Its cover
points are a conditional retry after an odd value (``c_cond_odd_retry``),
``LE_CHANGED`` (``c_changed``) and a DELETE release (``c_delete_release``).
The odd-result count never falls except at an allocation or at an acquire of
another object, which clears it, and the cover point ``c_odd_count_top`` is a
backoff at a count of 15.

The build parameters remove logic from the slots. Without PUT, the operation
kind, the conditional flag, the image flag and size and the DELETE fields are
gone, the held records read zero, and every release is the bare write of
v+2. With one table, the slots keep no table number and the CAS
and the release use table 0. Without IDO, the CAS is sent with IDO clear.

``ukv_lock`` counts ``CAS_ISSUED`` at the send notice, so that a discarded
CAS is not counted, ``CAS_FAILED`` for a completion that did not take the
lock, ``LEASE_EXPIRED`` for every ``LE_BUSY``, ``ATTEMPT_FAIL`` for every
``LE_CHANGED`` (the statistics block adds it to the validator's count) and
``CPL_STALE``.
``CPL_ERROR`` and ``CPL_MALFORMED`` are counted when the matched completion
is registered, and ``CPL_TIMEOUT`` when the error report leaves. It drives the
stamp counter that ``ukv_val`` compares with the record release stamps and
that ``ukv_wr`` compares with the deadline.

The error report takes two registers. The first holds the code, line address
and version of the slot picked by the round-robin pick, and the second forms
the address, the info word v+1 and the timeout count from them, so that
neither the pick nor an output carries an adder or a compare.

``rst_n`` itself gates only the event, CAS, release and error valids. The
statistic pulses and the cancel bits are gated by the registered copy of
``rst_n`` alone, because ``ukv_csr`` and ``ukv_txq`` are reset a cycle after
``rst_n`` falls and undo what a pulse did in the first cycle of reset.

The acquire queue holds one entry per context, so it cannot fill. The release
register needs no ready because ``ukv_wr`` queues one command per slot.

ukv_rd
------

``ukv_rd`` turns read commands into MRd requests, gives each request a tag,
places completion data in the request data buffer, and reports line 0 and the
end of each command to ``ukv_val``.

.. list-table:: Read engine blocks
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Work
   * - ``ukv_rd_cmdq``
     - 128-entry command queue in a RAM with a two-entry prefetch buffer. A
       command that finds the RAM empty and the buffer not full is written
       straight into the buffer
   * - ``ukv_rd_issue``
     - Sizes the first request of a command, keeps the command base for
       follow-ups, refuses a request of a table at its quarantine bound,
       issues one request per cycle (follow-ups first) when a tag is free,
       and holds up to two requests for ``ukv_txq``. A request issued while
       none is held is offered in its issue cycle
   * - ``ukv_rd_tags``
     - 256 tag slots (free, pending, quarantined after a timeout,
       quarantined after a malformed completion) with a generation bit, a
       sent flag, a stamp-pending flag, owner context, table, first-request
       flag, end line, destination, a 1-DW flag, and the region line and
       address bits 6:0 of the next byte expected
   * - ``ukv_rd_pick``
     - Free-slot picker in two pipelined levels of 16, so a slot taken in one
       cycle is hidden from the next pick
   * - ``ukv_rd_sweep``
     - Visits one slot per cycle, reads its stamp, times it out or frees it
       from quarantine, and writes the stamp RAM
   * - ``ukv_rd_bound``
     - Quarantined slots per table and the flag of each table at
       ``QUARANTINE_MAX``
   * - ``ukv_rd_cmdstate``
     - Per context the outstanding requests, the first error, the follow-ups
       left and their next line, and the done request
   * - ``ukv_rd_place``
     - Entry register for the beat from ``ukv_rxq``, tag lookup, the check
       of each piece against the bytes still expected, placement and the
       validator channel
   * - ``ukv_rd_buf``
     - Four banks and their per-bank arbiter, with the staging and cache copy
       write ports

Requests
~~~~~~~~

A bucket read and a first-line read are one 16-DW request, and a version read
is one DW with ``first_be`` 0xF and ``last_be`` 0. None of the three writes the
buffer. An object read goes to the buffer. Its first request runs to the next
256-byte boundary, and the rest is split into follow-ups of at most four lines
that are armed only when line 0 of the first request has arrived. With the
layout rule an object needs at most two requests. A misplaced object can need
three, which still works. The tag is {generation, slot}, generation 01 or 10.

The requester ID and IDO of a request's table are looked up when the request
enters the new-command or follow-up stage, so the header offered in the issue
cycle has only the stage select in front of it. A slot's fields are written
into the tag table one cycle after its allocation, from a register, because
nothing reads them before the request has been sent. The base RAM keeps, with
each command's line number, its upper 55 bits plus one, so that a follow-up
whose line carries into them only selects the sum. The sum is formed in two
halves, the lower as the command enters the new-command stage and the upper
as it issues.

Completions
~~~~~~~~~~~

Each completion beat is registered on entry, and the tag is looked up on the
first beat in the next cycle. A completion is valid when bits 9:8 are a read
generation, the slot is pending with that generation and the slot is not
ending in the placement stage. Each slot keeps the region line and address
bits 6:0 of the next byte expected, set from the request at allocation and
moved past every good piece that leaves bytes to come. The first beat is
placed at that line and later beats follow. A beat is written to the buffer
when the slot's destination is the buffer, and line 0 is sent to ``ukv_val``
whatever the destination. A completion ends its tag when it carries all
remaining bytes or has an error status. An error status also cancels the
follow-ups not yet issued when line 0 has not arrived, and the command's
status becomes ``RS_CPL_ERROR``.

A successful completion is malformed when any of these holds:

* ``lower_addr`` differs from the expected address bits 6:0.
* ``byte_count`` differs from the bytes still expected (4 for a 1-DW read,
  otherwise 64 per line from the next line to the end line).
* It is a Cpl without data.
* Its length exceeds ``byte_count``, or is shorter and does not end on a
  64-byte boundary. A length of 0 counts as 1024 DW.

A malformed completion writes neither the buffer nor a line message, and the
rest of its beats are dropped. In the placement stage its slot flips
generation and enters quarantine marked as malformed, so later pieces of the
read are stale. The command state counts the request as ended, cancels
follow-ups as for an error status, and keeps ``RS_MALFORMED`` as the status
when it is the command's first error.

Timeouts and quarantine
~~~~~~~~~~~~~~~~~~~~~~~

The completion timeout counts from the send notice on ``sent``, which
``ukv_top`` raises when the link core takes an MRd or CAS header. The notice
is registered on entry. A notice with a lock tag (bits 9:8 equal to 11) never
matches, because a read slot's generation bits are 01 or 10. A notice that
names a pending slot of its generation sets the slot's sent flag and writes
``now`` into the stamp RAM, and allocation clears the flag. The sweep compares
the age of every pending and sent slot with ``CPL_TIMEOUT``, so a read still
waiting in the engine or in ``ukv_txq`` never times out. The age and both
compares are computed in 16-bit halves over two stages to fit the clock. A
timed-out slot flips its generation and enters quarantine in the cycle of the
decision, and the command state counts it as a lost request with status
``RS_TIMEOUT`` one cycle later. The register keeps the 256-way tag lookup off
the per-context update. The delay is safe because the slot was not held by
the completion path when it timed out and cannot be matched afterwards, so
no completion of it reaches the command state in between.

A malformed completion also writes ``now`` into the stamp RAM in the cycle
its slot enters quarantine. The RAM has one write port, and a send notice in
the same cycle takes it. The slot is then marked as waiting for its stamp,
and the sweep writes the stamp on its next visit in a cycle without a notice.
A slot that waits for its stamp is never freed.

The sweep frees a quarantined slot at its first visit past these limits:

.. list-table:: Quarantine release
   :header-rows: 1
   :widths: 40 60

   * - Slot
     - Freed
   * - Timed out
     - Twice ``CPL_TIMEOUT`` after the send, one more timeout period after
       the timeout
   * - Malformed completion
     - ``CPL_TIMEOUT`` after the stamp, which is the completion's cycle, or
       the sweep's next visit when a notice took the stamp port

Each slot is visited every 256 cycles, so a timeout is reported and a slot is
freed at most 260 cycles past its limit. A slot that the completion path holds
in that cycle, or any slot in a cycle when a completion error is being logged,
is not timed out and is found on the next round. A visit whose slot is
allocated or stamped after its stamp was read is dropped.

Quarantine bound
~~~~~~~~~~~~~~~~

``ukv_rd_bound`` counts the quarantined slots of each table. A slot's table
is recorded at allocation and looked up when the slot enters quarantine
(malformed completion or timeout) and when the sweep frees it. In one cycle a
table can gain a slot from a malformed completion and one from a timeout, or
lose one to the sweep, and these events arrive late from the tag lookups.
Every possible next count and its compare with ``QUARANTINE_MAX`` are
therefore formed from the registers, and the events only select one. The flag
of a table is set when its count is at or above ``QUARANTINE_MAX`` and changes
in the same cycle as the count.

The issue stage refuses a request whose table's flag is set. A refused
request takes no tag, is not sent and logs nothing, and ``READ_REFUSED``
counts it once.

* A new command is refused at the head of the queue, whatever the tags and
  the transmit side are doing, so it never holds up a command of another table
  behind it. Its command ends with a done message of status ``RS_REFUSED``
  and no line. It waits one cycle only when a follow-up is refused in the
  same cycle, because both count in ``READ_REFUSED``.
* A follow-up is refused when its table reached the bound after the first
  request was sent. The command state cancels the follow-ups left, as after
  an error, keeps ``RS_REFUSED`` as the status when it is the first error,
  and sends the one done message once the requests already sent have
  returned. An error of those requests afterwards is still logged and
  counted.

``ukv_val`` answers a command ended with ``RS_REFUSED`` as a failed read,
so the request recovers as after a failed read of that kind.

Command state
~~~~~~~~~~~~~

The done message of a command is sent when its last request ends. When that
last request ends with line 0, the line message carries the done flag.
Otherwise a done picker sends it in a cycle without a line message.

A completion, a timeout and a refused follow-up can meet on one context in
one cycle. Each context computes its own next count, status and done flag
from its own fields and the decoded events, so no context number selects a
field on the way to a flag. The line message takes its done flag and status
from the context of the completion.

Buffer
~~~~~~

The buffer arbiter gives each bank, in order, to the completion write, then
to the staging write from ``ukv_rx`` and the copy write from ``ukv_cache`` in
alternating priority, then to the two readers (``ukv_tx`` and ``ukv_wr``) in
alternating priority. Completion writes are never held. Their bank is decoded
a cycle ahead, and that register selects each bank's write data. The grants
decode the bank again from the completion's line, so they do not wait for the
buffer tree of the 512-bit select. Staging and each reader hold one request,
and read data returns two cycles after the grant.

A copy write is not held. Its ready is high only in the cycle that the line is
written into its bank, so ``ukv_cache`` knows that every line of a copy is in
the region once its last ready has been seen. The staging and reader readies
therefore depend on the copy's valid and line in the same cycle, and
``ukv_cache`` must drive ``valid``, ``ctx`` and ``line`` from registers. In
the synthesis of ``ukv_rd`` alone, this path from the copy port to the reader
readies is the longest, and it meets the clock within the port budgets of the
constraints. The
priority between staging and copy flips whenever both want the same bank and
one of them is granted, so either waits at most one such turn behind the
other, and a completion write can still hold either back. Between staging and
copy the write data is selected by the copy's own bank and the priority flag,
without the completion term, because the completion's decoded bank selects
ahead of both.

.. list-table:: Buffer ports
   :header-rows: 1
   :widths: 22 16 62

   * - Port
     - Source
     - Rank and handshake
   * - Completion write
     - ``ukv_rd_place``
     - First, never held
   * - ``stage``
     - ``ukv_rx``
     - Second, alternating with ``copy_wr``. Holds one write, ready while the
       holding register is free or being granted
   * - ``copy_wr``
     - ``ukv_cache``
     - Second, alternating with ``stage``. Ready only in the cycle of the bank
       write, valid and fields held until then
   * - ``value_rd``, ``image_rd``
     - ``ukv_tx``, ``ukv_wr``
     - Last, alternating with each other. Hold one read each

Reset, events and build options
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers of ``ukv_rd`` are reset from a registered copy of ``rst_n``, so
the port itself drives only the gates that hold ``txreq``, ``rdval`` and the
buffer readies low from the cycle it falls. The registers leave reset one
cycle after the port. The readies stay low for that cycle, and the command
queue keeps a command that arrives in it.

``ukv_rd`` counts ``CPL_ERROR``, ``CPL_MALFORMED`` and ``CPL_STALE`` at the
placement stage, ``CPL_TIMEOUT`` at the sweep and ``READ_REFUSED`` at the
issue stage. It logs ``CPL_STATUS``, ``CPL_MALFORMED`` and ``CPL_TIMEOUT``,
each with the tag and the request address from the address RAM, one per cycle
with completion errors first.

With ``PUT_EN`` 0 the staging write and the image reader are left out, and
their ready and response outputs are tied low. The copy write is in every
build, because the cache serves GETs. With ``TABLES`` 1 the
requester ID and IDO enable of table 0 are used without a table select, and
one quarantine count serves every read.

The command queue holds one command per context and cannot fill. Issue stalls
when no tag is free or ``ukv_txq`` has not taken the two held requests, but a
refusal does not. The return path (placement, command state, validator
channel) has no stall.

ukv_wr
------

``ukv_wr`` sends the MWr requests of the engine, one command at a time. Its
command queue has 16 places, one per lock slot, because a slot has at most
one write outstanding.

An MSI request is taken into a holding register while the register is
empty, so ``msi.ready`` and the choice between an MSI and a command depend on
registers only. In the idle phase a held MSI goes first. It is one DW at the
MSI address with the data in its own lane, RO clear and requester ID
``pcie_completer_id``.
A command with an image reads the context's region lines through
``image_rd_bus`` into an 8-line buffer and sends them as MWr TLPs with RO set,
split at 256-byte boundaries. The first TLP starts at object offset 4 with one
DW less and byte enables that leave out bytes 0 to 3. The release follows, a
1-DW MWr of v+2 at the object's version word with RO clear. IDO and requester
ID come from the table descriptor. A command without an image sends only the
release.

A command with ``with_delete`` set sends three posted writes, with the
requester ID and IDO of the image writes. Data is address-aligned (byte lane i
carries the byte whose address mod 64 is i), and the byte enables mark exactly
the written bytes.

.. list-table:: Writes of a DELETE command
   :header-rows: 1
   :widths: 16 34 50

   * - Write
     - Address
     - Form
   * - Slot clear
     - {bucket_line, 000000} + 8 x slot
     - ``len`` 2, ``first_be`` and ``last_be`` 0xF, 8 zero bytes, RO set
   * - Flags write
     - {line_addr, 000000} + 4
     - ``len`` 1, ``first_be`` 0010, ``last_be`` 0, byte 5 of the object is
       0x02 (live clear, deleted set), RO set
   * - Release
     - {line_addr, 000000}
     - v+2 as for any command, RO clear

The image or the DELETE writes start one cycle after the command is taken, in
a check cycle that compares the command's deadline with the stamp. The stamp
is registered on entry, so the compare adds one to it. A command past its
deadline skips them, sends only the release and reports the skip. Writes that
have started are always sent to their end and followed by the release,
whatever the deadline.

One cycle after ``ukv_txq`` takes the release beat, ``ukv_wr`` reports done
for the context, with a flag when the image was skipped. ``ukv_lock`` turns
it into ``LE_RELEASED``, ``LE_BUSY`` or ``LE_EXPIRED``, so a response never
leaves before its release has entered the transmit queue. The checker
asserts that an image or the DELETE writes start only before the deadline and
are skipped only after it, with its own compare. It asserts that the DELETE
writes are sent only for a ``with_delete`` command, the flags write after the
slot clear and both ahead of the release, that the slot clear is 8 zero bytes
aligned to 8 with RO set, and that the flags write has ``first_be`` 0010, the
byte 0x02 in lane 5 and RO set. It covers a skipped image
(``c_image_skipped``), a DELETE's writes (``c_delete_writes``) and a DELETE
whose writes were skipped (``c_delete_skipped``).

The image reads, line buffer and TLP split are in ``ukv_wr_image``, which a
build without PUT leaves out together with the DELETE writes. Such a build
sends only releases and MSI writes. With one table the requester ID and IDO come from descriptor 0, and
without IDO the IDO bit of every write is clear.

The registers of ``ukv_wr`` are reset from a registered copy of ``rst_n``, so
the port drives only the gates that hold ``txreq``, the image reads, the done
report and ``msi.ready`` low. The registers leave reset one cycle after the
port, and ``msi.ready`` stays low for that cycle.

ukv_txq
-------

``ukv_txq`` holds every TLP the engine sends in a 32-entry pool, partitioned
as entries 0 to 15 posted, 16 to 27 non-posted and 28 to 31 completion.

.. list-table:: Transmit queue blocks
   :header-rows: 1
   :widths: 20 80

   * - Block
     - Work
   * - ``ukv_txq_ingress``
     - Round-robin commit grant over the four writers (rd, lock, wr, rxq). A
       writer requests only when its class has a free entry. Posted beats
       go into the payload buffer as they arrive, and the entry commits on
       the last beat. Computes the ordering ID (requester ID, or completer
       ID for a completion), the data credits and the 8-byte payload word of
       a single-beat TLP for every writer, and the grant selects one. Clears
       IDO in a build without IDO
   * - ``ukv_txq_pool``
     - Busy bits and the lowest free entry per class
   * - ``ukv_txq_dep``
     - At commit, a dependency row against every older waiting entry from
       ``ORDER_TABLE`` through ``ord_must_wait``. Columns clear as entries
       leave
   * - ``ukv_txq_age``
     - Age matrix. Picks the oldest ready entry of each class and the oldest
       eligible entry overall
   * - ``ukv_txq_credit``
     - Header and data credit counters per class, less the entry picked in
       the previous cycle
   * - ``ukv_txq_discard``
     - Registers the cancel bits of the lock slots, keeps the generation and
       slot of every non-posted entry with a lock tag, marks the entries of
       cancelled slots and sends the discard notice
   * - ``ukv_txq_sched``
     - Ready is waiting with a clear row. The oldest ready entry of each
       class with enough credits, and every marked entry, becomes eligible
       one cycle later. The class picked in the previous cycle is skipped,
       and the oldest eligible entry is handed to the sequencer, or removed
       when it is marked
   * - ``ukv_txq_seq``
     - Reads the entry store and the posted payload one beat per cycle into
       a four-beat output FIFO, and frees the entry when its last beat is
       read
   * - ``ukv_txq_pbuf``
     - 16 slots of four lines with byte enables. A fifth beat of an
       unaligned 256-byte payload is merged into line 0 of its slot

A posted entry depends only on older posted entries, so posted writes pass
reads and completions that lack credits. Non-posted entries keep their order,
and completions keep theirs. The cells left free by the specification are
those marked in ``ORDER_FREE``.

A marked entry leaves without credits, whatever its row holds, because it is
never sent and so cannot pass another TLP. The pick of a marked entry clears
its column and its waiting bit as a send does, and blocks its class in the
next cycle, but takes no credits and is not handed to the sequencer. The
pool takes the entry back in the following cycle, and the notice carries its
tag to ``ukv_lock``. A CAS that was picked to be sent before its cancel
arrived is sent. The lock writer may withdraw a CAS it has offered only when
the cancel bit of its slot is set, and the checker asserts this. The checker
also asserts that only marked entries are removed, that none is sent after
its cancel, and that removals take no credits and move no departure out of
order.

Because of the class skip, one class is picked at most every other cycle. The
sequencer accepts a new pick only when it is idle or issues the last beat of
the current TLP. Its last-beat flag is registered a cycle ahead of the beat
it marks, and the scheduler applies the sequencer's ready after the age
matrix, so the ready costs only a gate at the end of the pick path.

A writer's ready does not wait on the grant logic. The round-robin order is
kept decoded in a register, and a ready is the free-entry flag of the
writer's partition, cleared by the request of any writer that comes before
it (for ``wr``, only its last beat requests). The ready is not gated by the
writer's own valid. The commit fields of every writer are prepared before the
grant, which only selects one of them, and the commit registers load in every
cycle because they are read only with ``commit_valid``.

The unit is reset from a registered copy of ``rst_n``, so the port drives
only the gates that hold the readies and ``pcie_tx_valid`` low. The ingress,
its pool and the registered credit increments are reset while ``rst_n`` and
the copy are both low, so that a writer can be taken and the increments
released by the link core are counted from the first cycle after reset. The
rest of the unit leaves reset one cycle later.

ukv_rxq
-------

``ukv_rxq`` takes a beat in every cycle out of reset and never stalls the
link. Its registers are reset from a registered copy of ``rst_n``, and
``rst_n`` itself gates only the outputs: ``pcie_rx_ready``, the four
``pcie_rx_cred_*`` releases and the valids of ``rd_cpl``, ``lock_cpl``,
``mmio_bus`` and ``txreq``. They are low in every cycle of reset, the first
included, and a release registered just before reset never reaches the link
core. The ready register is a second copy of ``rst_n`` that drives only the
ready and the accept, so the ready rises in the second cycle after reset,
together with the copy. It classifies a TLP on its first beat. A completion with tag bits 9:8
equal to 11 goes to ``ukv_lock``, 01 or 10 to ``ukv_rd``, and 00 is counted as
``CPL_STALE`` and dropped. MWr, MRd and CAS are host requests, and any other
type is unsupported.

.. list-table:: Host request buffers
   :header-rows: 1
   :widths: 24 12 64

   * - Buffer
     - Entries
     - Content
   * - posted
     - 8
     - Offset, data and byte enables of a 1-DW MWr to BAR 0
   * - non-posted
     - 8
     - Every MRd and CAS, with completion fields, data credits and the count
       of host writes received before it
   * - pending
     - 8
     - Completions whose request has left the non-posted buffer
   * - read data
     - 8
     - Register values returned by ``ukv_csr``

``mmio_bus`` serves host requests in the order they arrived. The request at
the head of the non-posted buffer leaves once every host write received
before it has been taken by ``ukv_csr``, and a supported MRd then goes ahead
of every write received after it. Its completion is sent when the data has
returned. An unsupported request (another BAR, more than one DW, or a CAS)
goes straight to the pending buffer without using ``mmio_bus`` and is
answered with a UR completion. An MWr of more than one DW or outside BAR 0 is
dropped at once and its credits released.

No write is offered while the head of the non-posted buffer has no earlier
write left to wait for, even when that head is an unsupported request. A read
behind an unsupported request can carry the same count of earlier writes, and
a write taken in the cycle the unsupported request leaves would pass that
read. The unsupported request leaves in one cycle, so the writes lose at most
that cycle.

A completion is held on ``txreq`` unchanged until ``ukv_txq`` takes it. The
data of a UR completion is driven to zero, because the head of the read data
buffer it would otherwise show changes when a later read's data returns.

A posted credit is released when its write is taken by ``ukv_csr``. A
non-posted credit is held until the completion has been taken by
``ukv_txq``, so the non-posted and pending buffers together never hold more
than 8 requests, and the head of the non-posted buffer always finds room in
the pending buffer. A read therefore never waits for the transmit side, and
``ukv_csr`` takes one request per cycle. Every request is offered in the cycle
after it arrives, and a read waits behind at most the 8 writes of the posted
buffer. The initial 8 credits of each kind are announced in the fourth cycle
after reset ends. The buffers cannot overflow because the link core sends a
host request only with credits.

Completions to the engine pass a 4-entry hold FIFO. A beat waits there until
``ukv_csr`` has applied every host write received before it, and once a beat
waits, later beats queue behind it. A host request uses one cycle of
``mmio_bus`` and takes at least one beat of the receive stream, so host writes
drain as fast as they arrive and a beat waits for at most two cycles.

The checker of ``ukv_rxq`` asserts the arrival order at ``mmio_bus``, the room
in the pending buffer, the wait of the head request, the count of every
credit against what was announced, and the outputs held low in reset and in
the first cycle after it.

``ukv_rxq`` counts ``CPL_STALE`` (tag bits 00) and ``MMIO_UNSUPP``, and logs
``MMIO`` for unsupported requests with the request address and
{write, BAR hit, length} as info.

ukv_tx
------

``ukv_tx`` builds one response frame per context. The response queue has a
place per context. A response is popped when the 16-entry descriptor queue has
room, and its reply record is read from ``ukv_ctx``. A GET or MULTI_GET key
answered OK with a non-zero value length also claims ring lines for the whole value and reads its
region lines, at most 16 in flight, into the 64-line value ring. Each line is
masked to the value bytes and summed in a tree, and the value's sum waits in a
16-entry queue.

.. list-table:: Frame pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - F1
     - Takes the descriptor and, for a value, its sum. Captures the engine
       MAC, IP and port
   * - F2
     - Lengths, beat and line counts, header words summed in groups of four
   * - F3
     - Partial sums added
   * - F4
     - Folded and complemented checksums. A UDP checksum of zero is sent as
       0xFFFF
   * - emit
     - One beat per cycle while the 8-beat output FIFO has room. The room
       flag is registered from the FIFO count of the next cycle. Beat b reads
       value line b from the ring
   * - S1
     - Places the 58 header bytes in beat 0 and shifts the value by 18 bytes
       across later beats, masks the last beat by ``tkeep``

The response opcode is the request opcode with bit 7 set (0x83 for a
DELETE, 0x84 for a MULTI_GET key). Only a GET or a MULTI_GET key answered OK
carries a value. Header byte 11 carries ``reply.index`` of a MULTI_GET key,
zero-extended, and is zero for every other opcode. The version field is sent
from ``resp.version`` for OK and VERSION_MISMATCH and as zero for every other
status. ``ukv_ctx`` gives version 0 to a VERSION_MISMATCH answered at once.

The context is reported done one cycle after the MAC takes the last beat, and
``TX_FRAMES`` counts the same event. The response queue has a place per
context, and the descriptor, line read and sum queues are bounded by the 16
descriptor credits. The checksum pipeline stalls only while
F4 waits for the emitter.

The response queue holds the whole ``resp_t``, fill request included, in its
register-file FIFO. The descriptor queue leaves the fill request out, because
the frame does not use it.

Fill lines
~~~~~~~~~~

A value's lines are read from region line 0, since the value starts at byte 40
of line 0, to the line that holds its last byte, which is
ceil((40 + value length) / 64) lines. For an answer with status OK and
``resp.fill.valid``, every line read for it is also passed on ``fill`` to
``ukv_cache``, unmasked, in the cycle its data returns from the buffer. The
fill port has no ready, so it never stalls ``ukv_tx``.

.. list-table:: Fill port
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Value
   * - ``valid``
     - A line of an answer with a fill request is returning on ``value_rd``
   * - ``first``, ``last``
     - Line 0, and the value's last line
   * - ``line``
     - Region line index, 0 to 3
   * - ``data``
     - The region line as read, before masking
   * - ``fill``
     - The answer's fill request, with ``valid`` set

Each line read carries a fill flag and its index in the tag that already
carries its first, last and byte count. The fill request itself waits in a
16-entry queue from the reply read until the answer's last line returns.
Every answer in that span holds a descriptor credit, so the queue cannot
overflow. Lines of one answer can be spread over several cycles when the
buffer arbiter holds a read back, but no line of another answer comes between
them, because lines return in read order.

ukv_cache
---------

``ukv_cache`` keeps copies of small objects in ``ENTRIES`` entries (128,
a power of two), direct-mapped by the low hash bits. The valid bit, table,
the hash bits above the index, the top two bits of the fill stamp and the
pin of each entry are flops, so that a flush, an expiry or reset clears
entries in one cycle. The line address, slot size, copied lines and fill
stamp are in a register file. The data array holds 4 lines per entry in two
one-port banks. Entry e keeps line l in bank e mod 2 at address
{e div 2, l}.

.. list-table:: Ports
   :header-rows: 1
   :widths: 16 22 62

   * - Port
     - Type
     - Use
   * - ``stamp``
     - 32 bits in
     - The lock unit's free-running stamp
   * - ``cfg``
     - ``ukv_cfg_if.unit``
     - Cache bits, flush generations, flush pulses and ``lifetime``
   * - ``admit``
     - ``ukv_admit_if.mon``
     - Table and hash of every admission that is not dropped
   * - ``hint``
     - ``ukv_hint_if.cache``
     - The admitted context, one cycle after the admission, when its entry
       is valid, of its table and hash, and the table's cache bit is set
   * - ``copy``
     - ``ukv_copy_if.cache``
     - Copy requests, one per context, never refused
   * - ``region``
     - ``ukv_bufwr_if.src``
     - Copied lines into the context's region, valid held until ready
   * - ``val``
     - ``ukv_cacheval_if.cache``
     - One message per copy request, held until ready
   * - ``fill``
     - ``ukv_fill_if.cache``
     - Answer lines of a clean GET, taken or dropped, never stalled
   * - ``evt``
     - ``ukv_event_if.src``
     - ``CACHE_FILLS`` and ``CACHE_FILL_DROPS``, registered. Every other
       field is tied low

Copy
~~~~

Copy requests wait in a FIFO of one place per context. A request is taken
from the FIFO only when the decision stage will be free as it arrives
there, so the stages below never hold two requests.

.. list-table:: Copy pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - pop
     - Takes the FIFO head and reads the entry's fields from the register
       file
   * - B
     - Compares valid bit, table and hash bits of the entry. Subtracts the
       fill stamp from ``stamp``
   * - C
     - Compares the age with ``lifetime`` and reads the table's cache bit
       in its first cycle, and decides from its second. The copy passes when
       the entry matched, is younger than ``lifetime``, its table's cache bit
       is set, the entry is still valid,
       no fill starts on it in the same cycle, and no commit reached the
       entry since its fields were read. A pass pins the entry and enters R
       as R frees. A failure loads the failed-check register at once
   * - R
     - Reads one line a cycle from the entry's bank, at most 4 lines
       between the read and the region write. Unpins after the last read
   * - return
     - Catches the bank's read data into a 4-line FIFO
   * - region
     - Writes the FIFO head into the region. Line 0 is kept with the
       entry's fields as the copy's message, and the message moves to
       ``val`` after the last line was accepted

A copy passes C with a pin only as R frees, so exactly one copy holds a pin
and the pin of an entry is a flag. The decision stage waits for R, not the
request FIFO, so the next copy's re-check overlaps the current copy's reads,
and the region writes of one copy overlap the reads of the next. A 4-line
copy takes 4 cycles of the data port, and with the region and ``val``
always ready the unit copies one 4-line entry every 4 cycles, and a
re-check takes 3 cycles of the decision stage. A request
meets these latencies with nothing ahead of it and the region and ``val``
ready:

.. list-table:: Latencies
   :header-rows: 1
   :widths: 60 40

   * - From, to
     - Cycles
   * - Admission to hint
     - 1
   * - Copy request to first region write
     - 9
   * - Copy request to message, 4 lines
     - 14
   * - Copy request to failed-check message
     - 7
   * - Last fill line to a valid entry
     - 2

The message of a failed check has ``copied`` clear and its other fields
zero. The failed-check register and the message of a finished copy take
turns for ``val``. Line 0 of a copy is held back from the region while the
message of the copy ahead has not moved on, so two messages at most wait.

Fill
~~~~

Answer lines are registered once and handled in the next cycle. At the
first line the entry's pin is read. A pinned entry drops the fill,
otherwise the valid bit clears and the line is written. A later line is
written only while the fill is alive. A line is dropped, and its whole fill
with it, when a copy reads the same bank in that cycle, when its index is
not the next one, or when line 3 is not the last. At the last line the fill
commits when the table's cache bit is set, its flush generation equals the
fill's, and no flush pulse or clear cache bit of the table was seen since
the first line. The commit sets the valid bit, table, hash bits and stamp
bits, and writes the register file in the same cycle as the last data line.
A commit that reaches an entry between a copy's field read and its decision
fails that copy's check.

A flush pulse of a table clears every valid entry of the table. An entry
expires when the stamp's top two bits, registered, equal its stored bits
plus 2, so between 2\ :sup:`30` and 2\ :sup:`31` cycles after its fill
stamp. Reset clears every valid bit, pin, queued request and stage.

The registers of ``ukv_cache`` are reset from a registered copy of
``rst_n``, and the port itself drives only the gates that hold the ``hint``,
``region`` and ``val`` valids and the two counter pulses low in every cycle
of reset. The registers are still in reset in the first cycle after
``rst_n`` rises, so a copy request or fill line offered in that cycle is
lost. The context table and the transmit unit hold their valids low then.

Checks
~~~~~~

``ukv_cache_chk`` is bound to the unit. It holds every handshake stable
until it is taken, allows one queued copy per context and one message per
request, and numbers each fill to check that a copy reads only lines of the
fill that committed its entry, with that fill's fields. It also checks that
pins follow the reading copy, that no fill line meets a pin or a copy read,
that a commit follows every copied line and no flush since the first line,
and that an entry clears in the cycle after its expiry. The output valids
and counter pulses must be low in reset and in the first cycle after it, and
no copy request or fill line may arrive in that first cycle.

The proof in ``formal/cache/`` runs the entry control (entries, register
file and copy stages, without the data RAM) at 4 entries, so that two share
a bank, and a queue of 2, with free inputs. It checks the copy, pin, flush
and expiry properties above as a bounded proof of 16 cycles, which covers a
4-line fill, a copy of it and a second fill meeting the copy. It is not an
unbounded proof. k-induction fails on unreachable states of the copy stages,
whose invariants are not written.

ukv_csr
-------

``ukv_csr`` accepts a register access in every cycle out of reset. A read
returns its word three cycles after the request is taken (request register,
word select, response register). Writes to read-only and unmapped offsets are
ignored and logged, reads of unmapped offsets return zero and are logged, and
the absent descriptors of the one-table build read zero and ignore writes
without a log entry. ``RETRY_BUDGET`` 0 is stored as 1, and a ``GEOMETRY``
write above 24 is stored as 24, so that ``cfg_t`` is plain registers.
``ERROR_BUDGET`` is stored as written, 0 included. In the one-table build the
descriptors of tables 1 to 7 are not built. The PUT enable (bit 1) and the
DELETE enable (bit 3) of ``TBL_CTRL`` are stored only in a build with the PUT
path, so they read as zero without it. The cache enable (bit 4) is stored in
every build and is clear at reset. ``ID`` reads 0x554B0103 from the release
number in ``ukv_pkg``, and ``CACHE_CAP`` reads ``CACHE_ENTRIES`` in bits 15:0
and ``CACHE_LINES`` in bits 23:16 (0x00040080).

Cache flushes
~~~~~~~~~~~~~

Each table keeps a 16-bit flush generation, zero at reset, in
``cfg.tables[t].flush_gen``. The writes below step the generation of a table
by one and pulse ``cfg.cache_flush[t]`` for one cycle. The pulse and the new
generation are registered at the same edge as the written register, so all
three reach ``cfg`` in the same cycle, one cycle after the write is decoded.

.. list-table:: Writes that flush
   :header-rows: 1
   :widths: 35 65

   * - Write
     - Tables flushed
   * - ``TBL_CTRL`` that leaves ``CACHE`` or ``ENABLE`` clear
     - That table, whatever the bits held before
   * - ``BASE_LO``, ``BASE_HI``, ``GEOMETRY``, ``REQ_ID``
     - That table
   * - ``LIFETIME``
     - Every table of the build, in one cycle

A write that the map ignores (a read-only or absent descriptor register)
flushes nothing. The tables absent from the one-table build have no
generation and never pulse.

The registers of ``ukv_csr`` are reset from a registered copy of ``rst_n``,
which takes the statistics and the error log off the reset tree. The request
ready follows the copy, so a request is taken from the second cycle after
reset, when the registers have left reset. The copy is still high in the
first cycle of reset, so the request ready, the response valid and the MSI
request are also gated with ``rst_n``.

Each counter is split into a 16-bit low part that adds the registered pulses
of all units and a 32-bit high part that adds the low part's carry one cycle
later. A read of +0 resolves the pending carry and stores bits 47:32 in the
counter's snapshot, which +4 returns.

.. list-table:: Counter sources
   :header-rows: 1
   :widths: 40 12 48

   * - Counters
     - Unit
     - Event
   * - ``RX_FRAMES``, ``DROP_*``, ``GET_REQUESTS``, ``PUT_REQUESTS``,
       ``DELETE_REQUESTS``
     - rx
     - End of the frame checks
   * - ``RESP_*`` (``RESP_MISMATCH`` included), ``LOCKED_PATH``,
       ``CONFLICT_WAIT``
     - ctx
     - Response issued, ``VD_FALLBACK``, chain append
   * - ``ATTEMPT_FAIL``, ``KEY_MISMATCH``
     - val
     - Failed optimistic attempt, unlocked key mismatch
   * - ``CAS_ISSUED``, ``CAS_FAILED``, ``LEASE_EXPIRED``
     - lock
     - CAS taken by ``ukv_txq``, CAS not granted, ``LE_BUSY``
   * - ``CPL_TIMEOUT``, ``CPL_ERROR``, ``CPL_MALFORMED``
     - rd
     - Read tag timed out, read completion with an error status, malformed
       read completion
   * - ``ERR_RECOVERED``, ``ERR_FAILED``
     - ctx
     - Response after an error restart, ``ERROR`` after a failed read
   * - ``CPL_STALE``
     - rd, lock, rxq
     - Stale read completion, stale lock completion, tag bits 00
   * - ``TX_FRAMES``
     - tx
     - Last beat taken by the MAC
   * - ``MMIO_UNSUPP``
     - rxq
     - Unsupported host request
   * - ``CACHE_HITS``, ``CACHE_STALE``
     - ctx
     - Answer from a copy, cached attempt sent to its bucket read
   * - ``CACHE_FILLS``, ``CACHE_FILL_DROPS``
     - cache
     - Fill committed, fill dropped

The error log takes at most one report per source per cycle. Reports are
registered, the lowest source wins (rx, ctx, val, lock, rd, rxq, tx, cache,
then ``ukv_csr`` itself), every report adds to ``ERR_COUNT``, and a second report
in the capture cycle sets ``OVERFLOW``. A capture with ``MSI_CTRL.ENABLE``
set raises one MSI request toward ``ukv_wr``. Captures whose MSI has not yet
been taken are counted (up to 255), so a capture made while ``ukv_wr`` still
holds the previous request gets its own MSI. The error code is passed through
unchanged, so ``CPL_MALFORMED`` (6) needs no logic of its own. The in-flight
count of each table adds the increments and decrements of all units.

Request flows
-------------

GET
~~~

1. ``ukv_rx`` claims a context on the first beat, checks the frame, hashes the
   key and admits the request. ``ukv_ctx`` writes the key and reply records.
2. ``ukv_ctx`` sends ``RD_BUCKET`` marked fresh. ``ukv_rd`` sends a 16-DW MRd,
   and line 0 with done goes to ``ukv_val``, which stores it as the candidate
   list and answers ``VD_CANDIDATE`` or ``VD_NOT_FOUND``.
3. ``ukv_ctx`` sends ``RD_OBJECT``. The completions go to the region, line 0
   also goes to ``ukv_val``, and a second request is issued after line 0 when
   the object is over four lines.
4. At done, ``ukv_val`` answers ``VD_OBJECT_OK`` with v1. A key mismatch gives
   ``VD_CANDIDATE`` for the next slot, and a torn or odd object gives
   ``VD_RETRY`` or ``VD_FALLBACK``.
5. ``ukv_ctx`` sends ``RD_VERSION``, a 1-DW read. ``ukv_val`` answers
   ``VD_HIT`` when v2 equals v1 and is even.
6. ``ukv_ctx`` sends the response to ``ukv_tx``, which reads the reply record
   and the value lines and sends the frame. Its done frees the context.

A ``VD_RETRY`` puts the context on the wheel, and the expiry restarts it at
step 2 without the fresh mark.

Locked GET
~~~~~~~~~~

1. The failed attempt that reaches ``RETRY_BUDGET`` gives ``VD_FALLBACK`` with
   the candidate and version v. ``ukv_ctx`` appends the context when the
   conflict entry is owned or handing off, and otherwise takes ownership and
   sends ``LK_ACQUIRE``.
2. ``ukv_lock`` allocates a slot and sends the CAS of v to v+1. When it returns
   v, the slot records the object and v for ``ukv_val`` and sends
   ``LE_GRANTED``.
3. ``ukv_ctx`` sends ``RD_OBJECT`` marked locked. ``ukv_val`` answers
   ``VD_CHECK_OK`` when the key matches and the header is sane.
4. ``ukv_ctx`` sends ``LK_RELEASE`` without image. ``ukv_lock`` sends the
   release command, ``ukv_wr`` sends the 1-DW MWr of v+2 and reports done, and
   ``ukv_lock`` sends ``LE_RELEASED``.
5. ``ukv_ctx`` responds OK with v+2, the version of the event, and the value
   length, ends its ownership and wakes the chain head. The engine's own
   read-only lock changed no data, so v+2 names the value that was read.

A ``VD_CHECK_FAIL`` in step 3 sends ``LK_RESTART``. After ``LE_RELEASED`` the
context reads the bucket again (``RD_BUCKET``, then ``RD_LINE0`` on the
candidate, ``VD_OBJECT_OK``) and sends ``LK_ACQUIRE`` to the slot it still
owns. ``VD_NOT_FOUND`` on that path sends ``LK_FINISH`` and answers at once.
A first line whose object is not live gives ``VD_CHECK_FAIL`` there as well,
and its ``LK_RESTART`` finds the slot owned without the lock, so the slot
sends ``LE_RELEASED`` without a write and the context reads the bucket again,
or ``LE_BUSY`` when the lease has expired.
``LE_BUSY`` and ``LE_ERROR`` answer BUSY and ERROR.

PUT
~~~

1. ``ukv_rx`` writes the new object image into the context's region while the
   frame arrives and admits the request once the lines are written.
2. ``ukv_ctx`` appends the PUT when its conflict entry is owned or handing off.
   Otherwise it takes ownership and sends ``RD_BUCKET``.
3. After ``VD_CANDIDATE`` it sends ``RD_LINE0``, whose data goes only to
   ``ukv_val``. ``ukv_val`` answers ``VD_TOO_LARGE``, ``VD_NOT_FOUND`` or
   ``VD_OBJECT_OK`` with v1 made even.
4. ``ukv_ctx`` sends ``LK_ACQUIRE``, and ``ukv_lock`` answers ``LE_GRANTED``
   as for a locked GET.
5. ``ukv_ctx`` sends ``RD_LINE0`` marked locked, and ``ukv_val`` answers
   ``VD_CHECK_OK`` when the key matches and the object is live.
6. ``ukv_ctx`` sends ``LK_RELEASE`` with the new object's lines. ``ukv_wr``
   reads the image from the region, sends it from offset 4 with RO set and
   then the release of v+2 with RO clear, and reports done when the release
   is in ``ukv_txq``.
7. On ``LE_RELEASED``, ``ukv_ctx`` responds OK with version v+2 and hands the
   conflict entry on.

DELETE
~~~~~~

1. ``ukv_rx`` admits the DELETE with ``is_put`` clear, ``cond.is_delete`` set
   and no new lines. ``ukv_ctx`` treats it as a PUT until it holds the lock: it
   owns or joins the conflict entry, sends ``RD_BUCKET`` and ``RD_LINE0`` with
   ``is_put`` set, and sends ``LK_ACQUIRE`` with ``is_put`` set on
   ``VD_OBJECT_OK``. With no new lines the validator never answers
   ``VD_TOO_LARGE``.
2. On ``LE_GRANTED``, ``ukv_ctx`` sends ``RD_BUCKET`` of its bucket marked
   locked. ``ukv_val`` searches the new bucket line for the slot that links
   the line address of the held lock, without changing the stored candidates.
3. ``VD_CHECK_OK`` sends ``LK_RELEASE`` with ``delete_writes``, the bucket
   line and the verdict's slot. ``ukv_wr`` clears the slot, writes the flags
   byte and then the release of v+2.
4. On ``LE_RELEASED``, ``ukv_ctx`` responds OK with v+2 and wakes the chain
   head with a release record marked deleted.

``VD_CHECK_FAIL`` sends ``LK_RESTART`` and the request starts again at the
bucket read with its slot, as a PUT does. A failed bucket read under the lock
sends ``LK_RETRY``, and the ``LE_GRANTED`` that follows sends the locked
bucket read again.

Conditional PUT and DELETE
~~~~~~~~~~~~~~~~~~~~~~~~~~

A request with IF_VERSION is admitted with ``cond.conditional`` set and runs
as an unconditional one, with these changes:

1. At the unlocked first-line read ``ukv_val`` compares the version with the
   expected one. A different even version answers ``VD_MISMATCH``, and
   ``ukv_ctx`` responds VERSION_MISMATCH with that version, sending
   ``LK_FINISH`` first when it owns a slot.
2. Its ``LK_ACQUIRE`` carries ``conditional``. When the CAS returns another
   even version, ``ukv_lock`` keeps the slot without the lock and sends
   ``LE_CHANGED``. ``ukv_ctx`` counts a failed attempt and answers BUSY with
   ``LK_FINISH`` when it reaches ``RETRY_BUDGET``. Otherwise it backs off
   and sends ``RD_BUCKET`` with ``charge``, and the request starts again at
   step 1.
3. Once the lock is held, the request runs as an unconditional one and
   answers OK with v+2.

An expected version that is odd is answered VERSION_MISMATCH with version 0
at admission.

MULTI_GET
~~~~~~~~~

1. ``ukv_rx`` claims a context on the first beat and keeps the key fields as
   the beats arrive. At the last beat it takes the descriptor snapshot,
   counts the K keys in INFLIGHT, holds the MAC stream and waits until K
   contexts are free. It claims the K - 1 further contexts on consecutive
   cycles and passes the keys through the checks and the hash tree, one a
   cycle, each with its group.
2. The keys are admitted on consecutive cycles in index order. ``ukv_ctx``
   makes the first key of each group that does not join a conflict chain its
   leader and holds the leader's bucket read, and makes the group's later
   keys that do not join a chain its followers.
3. The decision on the batch's last admission starts every held leader,
   which sends ``RD_BUCKET`` marked fresh as step 2 of a GET does.
4. A ``VD_CANDIDATE`` or ``VD_NOT_FOUND`` of that read queues every follower
   for a replay. ``ukv_val`` decides the leader's stored line with the
   follower's signature on a free input cycle, copies it into the follower's
   candidate entry and answers the follower's own verdict, which counts
   ``BUCKET_SHARED``. Each follower then goes on from step 3 of a GET.
5. The leader goes on as a GET meanwhile, but a further bucket read or its
   free parks it until its count of waiting followers is zero.
6. Any other end of the leader's first read releases the followers. Each
   takes the path of a failed bucket read, with one error restart charged.
7. Each key is answered by ``ukv_tx`` as a GET with opcode 0x84 and its
   index in header byte 11.

Cached GET
~~~~~~~~~~

1. ``ukv_cache`` looks up the table and hash of the admission and raises the
   hint for its context one cycle later.
2. ``ukv_ctx`` decides the admission. A hinted GET or MULTI_GET key that
   joins no conflict chain sends ``copy_cmd_t`` instead of ``RD_BUCKET``.
3. ``ukv_cache`` checks the entry again, pins it, writes its copied lines
   into the context's region through ``copy_wr_bus``, drops the pin, and
   hands line 0 to ``ukv_val`` with the entry's fields. A failed check sends
   the message without a copy.
4. ``ukv_val`` judges line 0 as the first line of an object read and answers
   ``VD_OBJECT_OK`` or ``VD_STALE``. ``ukv_ctx`` sends ``RD_VERSION`` marked
   cached at the copy's line address.
5. ``ukv_val`` decides the version read against the copy's version and the
   filling GET's admission stamp, and answers ``VD_HIT``, ``VD_STALE`` or
   ``VD_STALE_ERR``. A hit is answered by ``ukv_tx`` from the region. A stale
   attempt sends ``RD_BUCKET`` marked fresh at once.
6. A clean ``VD_HIT`` of an ordinary GET answers with ``fill_t``, and
   ``ukv_tx`` passes the answer's lines to ``ukv_cache`` as it reads them.

Flow control and deadlock
-------------------------

Every command path into a unit is a queue with a place per context (read
commands, responses, acquires), a queue with a place per lock slot (write
commands) or a pending bitmap (events in ``ukv_ctx``). Each context sends a
command only after the answer to its previous one, so none of them can fill,
and ``ukv_ctx`` never waits on an output.

.. list-table:: Places that may stall
   :header-rows: 1
   :widths: 26 40 34

   * - Place
     - Stalls when
     - Effect
   * - MAC receive stream
     - no free context, no admission credit, staging FIFO full, or
       ``CTRL.ENABLE`` clear at a frame start
     - Frames wait at the MAC
   * - ``ukv_ctx`` S0
     - an older event on the same conflict entry is in S1 to S3
     - At most three cycles
   * - Read issue
     - no free tag, or two requests waiting for ``ukv_txq``
     - Read commands wait in their queue
   * - Writers into ``ukv_txq``
     - the class partition is full, or the port loses the commit grant
     - The writer holds its beat
   * - ``ukv_txq`` scheduler
     - a dependency row is set, or the class lacks credits
     - The entry waits in the pool
   * - Buffer readers
     - the bank is taken by a completion or staging write
     - One cycle per conflict
   * - MMIO reads
     - an earlier host write has not been taken
     - The host's non-posted requests wait in the receive buffer
   * - MMIO completions
     - ``ukv_txq`` has not taken the completion
     - The non-posted credit is held, and the host sends no further
       non-posted request once its credits are spent
   * - MAC transmit stream
     - ``mac_tx_tready`` low
     - Frames wait in ``ukv_tx``

The return path is ``ukv_rxq``, ``ukv_rd`` placement, ``ukv_val`` and the
``ukv_ctx`` pending bitmaps. It has no ready anywhere. ``pcie_rx_ready`` is
high out of reset, completion writes win every bank, the validator takes a
message every cycle, and verdicts and lock events only set pending bits. The
only wait on it is the hold behind host writes in ``ukv_rxq``, and host requests
drain into ``ukv_csr`` at one per cycle whatever the transmit side does. A
stall on the transmit side therefore cannot stop a completion, and tags, lock
slots and contexts are always returned.

Inside ``ukv_txq`` a posted entry never waits for a non-posted or completion
entry, so a release or image write can leave while reads lack credits. Reads
issued after a posted write wait for it, as the ordering table requires. When
the link withholds posted credits, reads behind a PUT stall until the credits
return, and the completions of earlier reads and the host's MMIO writes still
flow.

Reset
-----

``rst_n`` is synchronous. It clears every control register, valid bit,
pointer, counter, pending bitmap, conflict flag, tag state and lock slot, and
sets the registers to their reset values. RAM contents are not cleared,
because every word is written before it is read. Where a word can be read
before its first write (the conflict fields, the payload RAMs of ``ukv_ctx``,
the candidate and line result RAMs of ``ukv_val``), the value read is used
only behind a flag or pending bit that reset clears.

``mac_rx_tready``, ``pcie_rx_ready``, the buffer port readies and the
``ukv_csr`` request ready are low in every cycle of reset and in the first
cycle after it. Each is gated by ``rst_n``, and each unit keeps a running or
ready register for the cycle after. Every valid toward the MAC and the link
and every credit release on ``pcie_rx_cred_*`` is gated by ``rst_n``, and
the output FIFOs are empty after reset.

Every unit resets its registers from its own registered copy of ``rst_n``, so
the units leave reset one cycle after the port. The port drives only these
copies and the gates that hold the unit outputs low, which keeps its buffer
tree short on the paths to the output ports. Because the copy is still high
in the first cycle of reset, the readies, valids and credit releases of each
unit are gated with ``rst_n`` itself. The exceptions are the free context
offer of ``ukv_ctx``, which is gated with the copy because it reaches
``mac_rx_tready`` through the admission logic of ``ukv_rx``, and the event
pulses and discard bits, which ``ukv_csr`` and ``ukv_txq`` clear again in
their own reset. The units need ``rst_n`` held low for at least two cycles.
``ukv_ctx`` offers its first free context in the third cycle after reset.
``ukv_rxq`` announces its receive credits in the fourth cycle after reset
ends. The ``ukv_txq`` credit counters start at zero and count the
increments the link core releases from the first cycle after reset.
Statistics, the error log and the lock records start cleared, and the read tag
generations start at 01.

Build options
-------------

.. list-table:: Build parameters as implemented
   :header-rows: 1
   :widths: 12 30 58

   * - Parameter
     - Reaches
     - Effect
   * - ``PUT_EN``
     - ``ukv_rx``, ``ukv_ctx``, ``ukv_val``, ``ukv_lock``, ``ukv_rd``,
       ``ukv_wr``, ``ukv_csr``
     - 0 makes every PUT answer UNSUPPORTED at admission and removes the PUT
       logic by generate: the staging block and image sizing of ``ukv_rx``,
       the PUT fields and branches of ``ukv_ctx``, the PUT first-line checks
       of ``ukv_val``, the image release of ``ukv_lock``, the staging writes
       and image reads of ``ukv_rd`` and the image reads and value writes of
       ``ukv_wr``. The PUT enable bits of the descriptors read as zero and
       ``BUILD`` bit 0 is clear
   * - ``IDO_EN``
     - ``ukv_txq``, ``ukv_rxq``, ``ukv_wr``, ``ukv_csr``
     - 0 forces the IDO enable bits of the descriptors to zero, clears the IDO
       bit of host completions, engine writes and every committed entry,
       removes the ordering IDs and their compare from the dependency rows and
       clears ``BUILD`` bit 1
   * - ``TABLES``
     - ``ukv_rx``, ``ukv_ctx``, ``ukv_lock``, ``ukv_rd``, ``ukv_wr``,
       ``ukv_csr``
     - 1 answers requests for tables 1 to 7 with BAD_TABLE (UNSUPPORTED for a
       PUT), ties their descriptors in ``cfg_t`` to zero, reduces the table
       selects of the units to descriptor 0 and sets ``BUILD`` bits 7:4 to 1.
       Other values than 1 and 8 are rejected at elaboration

The four shipped builds are listed in ``rtl/build_full.f``,
``rtl/build_noput.f``, ``rtl/build_noido.f`` and ``rtl/build_onetable.f``.
