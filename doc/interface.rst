Updraft-KVS interface specification
===================================

Updraft-KVS answers key-value GET, PUT and DELETE requests that arrive as UDP
frames from a 100 GbE MAC. The table lives in host memory and belongs to host
software. The engine reads it over PCIe through its own transaction layer,
validates every GET against the object's seqlock version, and takes the
object's lock with a PCIe AtomicOp compare-and-swap (CAS) for PUTs, for
DELETEs and for GETs that keep losing the race against host writers. A PUT or
DELETE can be made conditional on the version that the client last saw. A
MULTI_GET asks for up to eight keys of one table in one frame, and the keys
that share a bucket share one bucket read.

This document states what is seen at the ports and registers of ``ukv_top``.
It is written so that a testbench can be built from it alone. Internal unit
boundaries are described in the microarchitecture guide and are not part of
this contract.

Clock and reset
---------------

The engine has one clock, ``clk``, at 384 MHz (period 2.604 ns), and one
synchronous active-low reset, ``rst_n``. The MAC streams and both PCIe streams
are on this clock, so the block has no clock-domain crossing. Reset behaviour
is described in `Reset`_.

Ports
-----

All ports are sampled or driven on the rising edge of ``clk``. A transfer on a
stream takes place in a cycle where both valid and ready are high.

.. list-table:: Clock, reset and link configuration
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Engine clock, 384 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``pcie_completer_id``
     - in
     - 16
     - Bus, device and function number of the engine, from the link core

.. list-table:: MAC receive stream (AXI-Stream)
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``mac_rx_tdata``
     - in
     - 512
     - Frame bytes, byte 0 of a beat in bits 7:0
   * - ``mac_rx_tkeep``
     - in
     - 64
     - Valid bytes, contiguous from bit 0. Only the last beat may be partial
   * - ``mac_rx_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``mac_rx_tuser``
     - in
     - 1
     - Frame error (bad FCS or PHY error), valid on the last beat
   * - ``mac_rx_tvalid``
     - in
     - 1
     - Beat valid
   * - ``mac_rx_tready``
     - out
     - 1
     - Engine accepts the beat

.. list-table:: MAC transmit stream (AXI-Stream)
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``mac_tx_tdata``
     - out
     - 512
     - Frame bytes, byte 0 of a beat in bits 7:0
   * - ``mac_tx_tkeep``
     - out
     - 64
     - Valid bytes, contiguous from bit 0. Only the last beat may be partial
   * - ``mac_tx_tlast``
     - out
     - 1
     - Last beat of a frame
   * - ``mac_tx_tvalid``
     - out
     - 1
     - Beat valid
   * - ``mac_tx_tready``
     - in
     - 1
     - MAC accepts the beat

The PCIe transmit stream carries every request and completion that the engine
sends. The PCIe receive stream carries host requests and the completions of
the engine's requests. Both have the same fields, listed once below with the
prefix ``pcie_tx_`` or ``pcie_rx_``. The receive stream also has
``pcie_rx_bar_hit``.

.. list-table:: PCIe TLP stream fields
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Width
     - Description
   * - ``valid``, ``ready``
     - 1
     - Handshake, one beat per transfer
   * - ``sop``, ``eop``
     - 1
     - First and last beat of a TLP
   * - ``type``
     - 3
     - 0 MRd, 1 MWr, 2 CAS, 3 Cpl, 4 CplD
   * - ``addr``
     - 64
     - Byte address of a request
   * - ``len``
     - 10
     - Payload length in DW for MWr, CAS and CplD, requested length for MRd
   * - ``first_be``, ``last_be``
     - 4
     - Byte enables of the first and last DW, as in PCIe
   * - ``tag``
     - 10
     - Tag of a request, or of the request a completion answers
   * - ``req_id``
     - 16
     - Requester ID
   * - ``cpl_id``
     - 16
     - Completer ID of a completion
   * - ``ro``, ``ido``
     - 1
     - Relaxed Ordering and ID-Based Ordering attributes
   * - ``cpl_status``
     - 3
     - Completion status: 0 SC, 1 UR, 2 CRS, 4 CA
   * - ``byte_count``
     - 12
     - Bytes remaining in the request, including this completion
   * - ``lower_addr``
     - 7
     - Address bits 6:0 of the first byte of a completion
   * - ``data``
     - 512
     - Payload, address-aligned
   * - ``be``
     - 64
     - Valid payload bytes of the beat
   * - ``bar_hit``
     - 6
     - Receive only: one-hot BAR of a host request

Header fields are valid on the ``sop`` beat and are ignored on the others.
A TLP without payload (MRd, Cpl) is a single beat with ``be`` zero.

.. list-table:: Flow-control credits
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Description
   * - ``pcie_tx_cred_ph``, ``_nph``, ``_cplh``
     - in
     - 8
     - Header credits released by the link core this cycle, per class
   * - ``pcie_tx_cred_pd``, ``_npd``, ``_cpld``
     - in
     - 12
     - Data credits released by the link core this cycle, per class
   * - ``pcie_rx_cred_ph``, ``_nph``
     - out
     - 8
     - Header credits released by the engine this cycle, per class
   * - ``pcie_rx_cred_pd``, ``_npd``
     - out
     - 12
     - Data credits released by the engine this cycle, per class

Frames
------

Every multi-byte field of a frame is big-endian. Request and response frames
are Ethernet II frames without VLAN tags, carrying IPv4 without options and
UDP. The MAC streams carry no FCS. The MAC checks and strips it on receive,
flags a bad frame with ``mac_rx_tuser``, appends it on transmit, and pads a
transmit frame shorter than 60 bytes.

Request frame
~~~~~~~~~~~~~

The UDP payload of a GET, PUT or DELETE is a 16-byte request header, a
32-byte key field and, for a PUT, the value. A GET or DELETE frame is 90
bytes (two beats). A MULTI_GET has a header of its own, described below.

.. list-table:: Request header
   :header-rows: 1
   :widths: 12 20 68

   * - Bytes
     - Field
     - Content
   * - 0-1
     - magic
     - 0x554B
   * - 2
     - opcode
     - 0x01 GET, 0x02 PUT, 0x03 DELETE, 0x04 MULTI_GET
   * - 3
     - table
     - Table number, 0 to 7
   * - 4-7
     - request ID
     - Returned in the response
   * - 8
     - key length
     - 1 to 32
   * - 9
     - flags
     - Bit 0 IF_VERSION. The other bits are ignored
   * - 10-11
     - value length
     - PUT: 0 to 472. GET and DELETE: ignored
   * - 12-15
     - expected version
     - Version e that a conditional request expects. Ignored unless
       IF_VERSION is set on a PUT or DELETE

The key field holds the key in its first ``key length`` bytes. The engine
forces the remaining bytes of the field to zero before hashing and comparing
it, whatever the frame carries.

A PUT or DELETE with IF_VERSION set is conditional (see `Conditional
requests`_). On a GET, IF_VERSION and the expected version are ignored.

A MULTI_GET carries K keys of one table, K from 1 to 8. Its UDP payload is
the 16-byte header below followed by K key fields of 32 bytes, so its UDP
length is 24 + 32K and the frame is 58 + 32K bytes. A batch of one key has
the size of a GET frame, and a batch of eight is 314 bytes (five beats). Key
i starts at frame byte 58 + 32i. Each key field holds its key in its first
bytes, and the engine forces the rest of the field to zero, as for a GET.

.. list-table:: MULTI_GET header
   :header-rows: 1
   :widths: 12 20 68

   * - Bytes
     - Field
     - Content
   * - 0-1
     - magic
     - 0x554B
   * - 2
     - opcode
     - 0x04
   * - 3
     - table
     - Table number, 0 to 7
   * - 4-7
     - request ID
     - Returned in every answer of the batch
   * - 8-15
     - key lengths
     - Byte 8 + i is the length of key i, 1 to 32 for a key that is present
       and 0 for keys K to 7

A frame is dropped without a response, and counted under its drop reason,
when any check below fails. Only the first failing reason in this order is
counted.

.. list-table:: Frame checks
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Frame is dropped when
   * - ``DROP_RUNT``
     - it is shorter than 90 bytes, or shorter than 14 bytes plus the IPv4
       total length
   * - ``DROP_MAC_ERROR``
     - ``mac_rx_tuser`` is set on its last beat
   * - ``DROP_ETHERTYPE``
     - the EtherType is not 0x0800
   * - ``DROP_IP_HEADER``
     - the IPv4 version is not 4 or the IHL is not 5
   * - ``DROP_FRAGMENT``
     - the MF flag is set or the fragment offset is not zero
   * - ``DROP_DST_MAC``
     - the destination MAC is not the engine's MAC address
   * - ``DROP_DST_IP``
     - the destination IP is not the engine's IP address
   * - ``DROP_PROTOCOL``
     - the IPv4 protocol is not 17 (UDP)
   * - ``DROP_UDP_PORT``
     - the destination port is not the engine's UDP port
   * - ``DROP_IP_CSUM``
     - the IPv4 header checksum is wrong
   * - ``DROP_UDP_CSUM``
     - the UDP checksum is not zero and is wrong. The sum covers the
       pseudo-header, which holds the UDP length field, and the datagram
       bytes that the frame holds up to the UDP length. The checksum field
       counts in the sum only as far as the UDP length covers it
   * - ``DROP_LENGTH``
     - the frame is longer than 14 bytes plus the IPv4 total length, the UDP
       length is not the IPv4 total length less 20, or is not 56 for a GET or
       a DELETE, or is not 56 plus the value length for a PUT, or is not
       24 + 32K with K from 1 to 8 for a MULTI_GET
   * - ``DROP_MAGIC``
     - the magic is not 0x554B
   * - ``DROP_KEY_LEN``
     - the key length is 0 or more than 32. For a MULTI_GET, a present key
       has a length of 0 or more than 32, or an absent key has a length
       other than 0

The frame checks are the same in every build. A frame that passes every
check is a request. It gets exactly one response, or one per key for a
MULTI_GET. Some requests are answered at once without touching host memory.

The conditions below are checked in this order, and the first that holds
gives the status.

.. list-table:: Requests answered at once
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Status
   * - Opcode is not GET, PUT, DELETE or MULTI_GET
     - UNSUPPORTED
   * - PUT in a build without the PUT path, or to a table whose PUT enable is
       clear. A table number that is not built has its PUT enable clear
     - UNSUPPORTED
   * - DELETE in a build without the PUT path, or to a table whose DELETE
       enable is clear. A table number that is not built has its DELETE
       enable clear
     - UNSUPPORTED
   * - PUT with a value length over 472
     - TOO_LARGE
   * - Conditional PUT or DELETE with an odd expected version
     - VERSION_MISMATCH, with version 0
   * - Table number not built, or table disabled
     - BAD_TABLE

A conditional PUT needs only the PUT enable. An odd expected version is
answered at once because no committed version is odd. A MULTI_GET is part
of every build and needs only the table's ENABLE. When its table is not
built or is disabled, each of its K keys is answered BAD_TABLE.

While ``CTRL.ENABLE`` is clear the engine accepts no frame, so
``mac_rx_tready`` stays low.

Response frame
~~~~~~~~~~~~~~

The response goes back to the requester. The Ethernet destination is the
request's source MAC, the source is the engine's MAC, and the EtherType is
0x0800. The IPv4 header has version 4, IHL 5, TOS 0, identification 0, flags
DF (0x4000), TTL 64 and protocol 17, the engine's IP address as source and the
request's source address as destination. UDP goes from the engine's port to
the request's source port, and its checksum is always computed (a computed
value of zero is sent as 0xFFFF). The UDP payload is a 16-byte response
header, followed by the value for a GET or a MULTI_GET key answered OK. A GET
of a 64-byte value gives a 122-byte frame (two beats).

.. list-table:: Response header
   :header-rows: 1
   :widths: 12 20 68

   * - Bytes
     - Field
     - Content
   * - 0-1
     - magic
     - 0x554B
   * - 2
     - opcode
     - Request opcode with bit 7 set (0x81 GET, 0x82 PUT, 0x83 DELETE, 0x84
       MULTI_GET)
   * - 3
     - status
     - See the status table
   * - 4-7
     - request ID
     - Copied from the request
   * - 8-9
     - value length
     - GET or MULTI_GET key answered OK: the value length. Otherwise 0
   * - 10
     - table
     - Copied from the request
   * - 11
     - key index
     - Index of the key within its MULTI_GET, 0 to 7. 0 in every other
       response
   * - 12-15
     - version
     - GET answered OK: the even version whose value was returned, as
       `GET`_ says. PUT or DELETE answered OK: the version v+2 written by the
       release. VERSION_MISMATCH: the even version that the engine found, or
       0 when answered at once. Otherwise 0

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - GET found the key, PUT stored the value, or DELETE removed the key
   * - 1
     - NOT_FOUND
     - No live object holds the key
   * - 2
     - BUSY
     - The lock could not be taken within the lease, or a PUT or DELETE
       reached ``RETRY_BUDGET`` failed attempts
   * - 3
     - ERROR
     - A read failed with no error restart left, or the lease expired
       before a failed read could be sent again under the lock, or the CAS
       completed with an error status, was malformed or timed out, or the
       request reached its lifetime limit
   * - 4
     - TOO_LARGE
     - The PUT value does not fit the object's slot size
   * - 5
     - UNSUPPORTED
     - Unknown opcode, or a PUT or DELETE that the build or table does not
       allow
   * - 6
     - BAD_TABLE
     - The table is absent or disabled
   * - 7
     - VERSION_MISMATCH
     - A conditional request found the key at another even version, or its
       expected version is odd

Host table layout
-----------------

Host memory is little-endian. Table *t* is an array of 2\ :sup:`G` buckets of
64 bytes at the table's base address, where G is the table's geometry
register. The base is 64-byte aligned.

The key hash is CRC-32C (the Castagnoli polynomial in reflected form,
0x82F63B78, initial value 0xFFFFFFFF, final inversion) over 33 bytes: the
32-byte zero-padded key field followed by the key length byte. Hash bits
G-1 to 0 select the bucket, and bits 31 to 16 are the signature.

A bucket has eight 8-byte slots. A slot is one little-endian 64-bit word.

.. list-table:: Slot
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 15:0
     - signature
     - Hash bits 31:16 of the object's key
   * - 19:16
     - size
     - Object size in 64-byte lines, 1 to 8
   * - 63:20
     - line address
     - Object byte address divided by 64

An all-zero slot is empty. The engine examines the slots in order 0 to 7, and
every slot whose signature matches and whose size is 1 to 8 is a candidate.
A slot with a matching signature and a size of 0 or over 8 is skipped.

An object is 64-byte aligned and at most 512 bytes. An object of up to 256
bytes must not cross a 256-byte boundary, and a larger one must start on a
256-byte boundary. The engine therefore reads an object of up to 256 bytes
with one read request.

.. list-table:: Object
   :header-rows: 1
   :widths: 12 20 68

   * - Offset
     - Field
     - Content
   * - 0
     - version
     - 32-bit seqlock version
   * - 4
     - key length
     - 1 to 32
   * - 5
     - flags
     - Bit 0 is the live bit. Bit 1 is the deleted bit, which the engine
       sets when a DELETE unlinks the object
   * - 6
     - value length
     - 16-bit, 0 to 472
   * - 8
     - key
     - 32-byte key field, zero padded
   * - 40
     - value
     - Value bytes

An object's header is sane when its live bit is set, its key length equals the
request's, its value length is at most 472 and 40 plus its value length fits
in the slot's size. The key matches when the key field and the key length both
equal the request's.

Versions
~~~~~~~~

An even version means unlocked and an odd one locked. Every writer, host
thread or engine, locks by CAS of the version from an even v to v+1 and
releases by writing v+2. Versions wrap through zero. The engine only tests
versions for equality and tests bit 0.

The object cache also assumes that no object is written 2\ :sup:`31` times
under its lock within ``LIFETIME`` cycles, so that a version compare over
that time cannot be fooled by a wrap.

Host software rules
~~~~~~~~~~~~~~~~~~~

The engine returns correct values only if host software keeps these rules.

1. A slot changes by one aligned 8-byte store.
2. An object's key is written before the object is linked into a slot and
   never changes afterwards.
3. An object is updated only while its lock is held.
4. An object that has been unlinked from its slot is marked not live while its
   lock is held, and is not written again.
5. The memory of an unlinked object is not reused for another key until
   ``LIFETIME`` cycles have passed since the unlink and every write of the
   requests alive at the unlink has reached memory. A release written at lease
   expiry for a CAS that was in flight is such a write, and so are the image
   writes and release of a PUT that started its image before its lifetime
   limit (see `Request lifetime`_). With T the completion timeout, B the
   largest backoff, R the retry budget and E the error budget, a request that
   never waits for credits or behind a conflict owner ends within
   LEASE + 3T + 2,560 + (R + E)(4T + B) cycles, so ``LIFETIME`` should not be
   set below that sum. The term T + 2,560 is the one cached attempt that a
   GET may make before its first bucket read (see `Object cache`_): a copy
   that waits behind the copies of every other context, and one version
   read. An object that a DELETE unlinked has its deleted bit set,
   and you may reclaim it under this rule, counting from the release of the
   DELETE.
6. When an object is replaced or moved to another address, its lock is held
   from before its value is copied until it has been unlinked and marked not
   live. Without this rule a PUT that takes the old object's lock between the
   copy and the unlink is lost.
7. The slot that links an object is changed only while the object's lock is
   held, except that an empty slot may be filled at any time. No object is
   linked by two slots. A DELETE relies on this rule to find the slot to
   clear.

The platform must also keep these assumptions: every aligned 64-byte line of a
read is sampled atomically, the lines of one read request are sampled in
increasing address order, and the link core delivers completions as PCIe
does. No completion follows one with a status other than SC for the same
request, none is delivered twice, and none arrives later than twice the
completion timeout after its request was taken on the transmit stream.

Request processing
------------------

This section describes the host memory traffic of each request. A
testbench can use it to predict the reads and writes that a request makes,
though their timing and interleaving with other requests are free.

GET
~~~

1. The engine reads the 64-byte bucket. No candidate answers NOT_FOUND.
2. It reads the object of the first candidate. A key mismatch in line 0 moves
   to the next candidate without counting a failure, because line 0 is sampled
   atomically and a linked object's key never changes. No candidate left
   answers NOT_FOUND.
3. An object of over 256 bytes is read with two requests. The second is sent
   only after the first completion of the first has arrived, so that the first
   version is sampled before every data line. Once the first completion has
   ended the attempt or the read, the second request may be left out. A
   failure of either request is recovered as a failed object read, even when
   line 0 has decided the attempt.
4. After the last data completion, the engine reads the 4-byte version again.
   When the first version was odd and no read-only lock record excuses it,
   or line 0 shows a header that is not sane, the attempt has already
   failed, so no re-read is sent.
5. The GET is answered OK when both versions are equal and even, the header is
   sane and the key matches. The value returned is the one read in step 2,
   and the version reported is the first version, except as said below for
   an attempt that a lock record excused.
6. Any other outcome is a failed attempt. The request waits for a backoff and
   starts again at step 1. After ``RETRY_BUDGET`` failed attempts it takes the
   locked path.

The backoff after failed attempt *n* is B + (r AND (B - 1)), where
B = ``BACKOFF_BASE`` shifted left by min(n - 1, ``BACKOFF_MAX``) and r is a
pseudo-random number. ``BACKOFF_BASE`` must be a power of two.

An engine operation that holds a read-only lock (a locked GET) records the
object and the version v its CAS took. A GET attempt on that object whose
first version was sampled before the lock's release was sent treats versions
v, v+1 and v+2 as unchanged, because a locked GET writes no data. An attempt
whose line 0 arrived after the release was sent never uses the record, so a
version that wraps, or an object reused after the lifetime of host rule 5,
cannot pass as unchanged. A record is dropped between 2\ :sup:`30` and
2\ :sup:`31` cycles after its release, and an attempt still in flight by then
fails safe and retries.

A GET attempt that a record excused in this way answers OK with version v+2,
whichever of v, v+1 and v+2 it sampled. The locked GET itself also answers
with v+2, the version of its release. A read-only lock changes no data and
always ends in the release of v+2, so you can use that version as the
expected version of a conditional request. This changes the version field of
release 1.0, which reported v.

Locked path
~~~~~~~~~~~

The locked path works on the candidate whose key matched.

1. The engine sends a CAS of the version from v to v+1, where v is the latest
   version it saw on the object, or one more than that version when it was
   odd. A failed CAS returns the current value r.
   An even r is retried at once with v = r, and an odd r is retried after a
   backoff with v = r + 1. The backoff after the k-th odd result since
   the first CAS on the candidate is that of failed attempt n = k. After a
   restart (step 3, or a conditional request's restart after an even
   value), k counts on when the CAS goes to the same object and starts
   again at 1 on another object. A
   conditional request keeps its compare value fixed instead (see
   `Conditional requests`_). A locked GET woken from a conflict chain by the
   final release of its owner, other than a DELETE, on the same object sends
   its first CAS with the version that release wrote (v+2 of the owner),
   because the object holds it unless a host writer took the lock in
   between.
2. The lease (``LEASE`` cycles) starts with the first CAS. When it expires, no
   further CAS is queued. A CAS queued before is sent when credits allow and
   is waited for, as is a CAS still in flight. If it took the
   lock, the release is written and the request answers BUSY, otherwise it
   answers BUSY at once.
3. Once the lock is held, the engine reads the object (the whole object for a
   GET, the first line for a PUT) and checks the key and the live bit, and for
   a GET also that the header is sane. A DELETE reads the bucket instead, as
   `DELETE`_ says. A failed check releases the lock and restarts at the
   bucket read, still on the locked path and within the lease. A GET on the
   locked path that finds its key in an object that is not live before it
   holds the lock restarts at the bucket read in the same way, without a CAS
   on that object, because host software may have moved the key. After the
   lease has expired, a failed check releases a held lock and answers BUSY
   without a restart.
4. A GET answers OK with the value read under the lock. A PUT writes its new
   image and answers OK. A DELETE clears the slot, marks the object deleted
   and answers OK.
5. The release is a posted 4-byte write of v+2 with RO clear, sent only after
   every completion and write of the locked phase.

Once the lock is held within the lease, the operation runs to its release and
answers its real result. After that point the lease only prevents a further
CAS or a restart.

A CAS that times out, returns an error status or gets a malformed completion
never leads to a release, because the lock may belong to a host writer. The
request answers ERROR, and the error log records the object address and the
version the CAS tried to set, so that host software can repair the object.

PUT
~~~

A PUT updates an existing key in place. Inserts are host operations, and
a key is removed by host software or by a DELETE.

1. The engine reads the bucket and the first line of each candidate in turn
   until the key matches. No match answers NOT_FOUND, which linearizes at that
   bucket read. A matching object that is not live is a failed attempt, as for
   a GET, because host software may have moved the key under host rule 6: the
   PUT waits for a backoff and reads the bucket again. After ``RETRY_BUDGET``
   failed attempts the PUT answers BUSY.
2. When the new object (40 bytes plus the value) needs more lines than the
   slot's size, the request answers TOO_LARGE.
3. The engine takes the lock as on the locked path and checks the key and live
   bit under it.
4. It writes the new object from offset 4 to the end of its last line as
   posted writes with RO set, split at 256-byte boundaries. Bytes 4 to 7 hold
   the key length, flags (live), and value length, and bytes past the value
   are zero.
5. It releases with a 4-byte write of v+2 with RO clear, so the release can
   never land before its data. The response is sent after the release has
   entered the engine's transmit queue.

DELETE
~~~~~~

A DELETE removes a key. Under the object's lock, it clears the slot that links
the object and marks the object not live and deleted.

1. Before the lock, a DELETE runs as step 1 of a PUT, with its NOT_FOUND,
   failed attempts and BUSY. It is never answered TOO_LARGE.
2. The engine takes the lock as on the locked path.
3. Under the lock, the engine reads the request's bucket again and looks for
   the slot whose line address (bits 63:20) equals the line address of the
   locked object, as the lock took it at its CAS. The line address alone
   decides, without the signature or the size, and the lowest matching slot
   is taken. The object's first line is not read again, because under host
   rules 4 and 7 an object that is still linked while its lock is held is
   live and keeps its key.
4. When no slot matches, the object has been unlinked. This is a failed check
   under the lock, so the engine releases the lock and restarts at the bucket
   read on the locked path. After such a restart a DELETE answers NOT_FOUND
   when the key is gone.
5. With the slot found, the engine clears it with one 8-byte write of zero,
   then writes the object's flags byte with the live bit clear and the
   deleted bit set (0x02), and then releases with a 4-byte write of v+2. The
   first two writes have RO set and the release has RO clear, so the release
   never lands before them. `Requests sent by the engine`_ gives their
   fields.
6. The response, OK with version v+2, is sent after the release has entered
   the engine's transmit queue.

After a DELETE answered OK, the slot that linked the object is zero, the
object's version is v+2 and its flags byte is 0x02, and nothing else of the
object or the bucket has changed. A DELETE answered OK linearizes at its lock,
and one answered NOT_FOUND at the bucket read that found no linked live
object with the key. A failed bucket read under the lock is recovered as a
read under the held lock, and a CAS that fails with an error answers ERROR
without a release, as on the locked path.

Conditional requests
~~~~~~~~~~~~~~~~~~~~

A conditional PUT or DELETE applies only if the object's version equals the
expected version e when the engine takes its lock, and it never applies on
another version. In every other respect it runs as its unconditional kind.

1. Before the lock, the request runs step 1 of a PUT, and a PUT also its size
   check (step 2). The matching live object's first line gives a version s.
   When s is even and equal to e, the CAS is sent with compare value e. When
   s is even and differs from e, the request answers VERSION_MISMATCH with
   version s and takes no lock. When s is odd, a host writer holds the lock,
   and the CAS is sent with compare value e. The comparison is plain
   equality, and no lock record takes part in it. A PUT whose value does not
   fit answers TOO_LARGE before s is compared.
2. Every CAS of the request compares with e. A CAS that fails with an odd
   value is retried with e after the backoff of the locked path. A CAS that
   fails with an even value gives no answer, because the object may have
   been deleted or moved in the meantime. It is counted in ``CAS_FAILED``
   and ``ATTEMPT_FAIL`` as failed attempt n, one more than the failed
   attempts before that CAS. At n = ``RETRY_BUDGET`` the request answers
   BUSY. Otherwise it waits for the backoff of failed attempt n and starts
   again at the bucket read with e, so that the next first-line sample
   decides, and further failed attempts count on from n.
3. The lease runs from the first CAS through such restarts. A restart that
   reaches its CAS after the lease has expired answers BUSY there, as on the
   locked path, while one whose first-line sample answers NOT_FOUND or
   VERSION_MISMATCH keeps that answer. A CAS that fails with an error answers
   ERROR without a release.
4. Once the lock is held, the request answers as its unconditional kind, OK
   with the release version e+2. A failed check under the lock means that
   the object has been unlinked. The request then releases and restarts at
   the bucket read on the locked path, still conditional on e.

A VERSION_MISMATCH linearizes at the first-line sample that found s, so s is
a version that the live key held within the request's lifetime. A CAS result
never gives VERSION_MISMATCH. Because the engine's own requests on one key are
serialized by the conflict entries, a conditional request reads the object
only after any engine lock on it has been released.

The condition is on the version of the object that links the key, not on the
object's history. When host software deletes a key and inserts it again, a
conditional request still in flight applies to the new object if its version
equals e. To avoid this, give a new object of a key a version that no client
can hold, for example one above every version the key had before.

MULTI_GET
~~~~~~~~~

Each key of a MULTI_GET is answered as a GET of that key would be, with
opcode 0x84 and the key's index in header byte 11. The answers of one batch
leave in any order and can interleave with other answers, so you match them
by request ID and index. Every counter that counts a GET counts each key.

Each key is linearizable on its own. It returns a value that its key held,
or its absence, at one instant between the arrival of the batch's last beat
and the key's own answer. The batch as a whole is not atomic, so two keys of
one batch can be answered from different instants.

The engine takes one snapshot of the table's descriptor (its presence,
ENABLE and GEOMETRY) for the whole batch when it checks the frame. The
answer at once, every key's bucket and the grouping of the keys all use it,
so a later enable write or reconfiguration never splits a batch. The batch
counts in INFLIGHT from the snapshot, key by key, until each key is answered.

A batch is admitted only when K contexts are free, and its keys are then
admitted in index order on consecutive cycles. While the engine hashes the
keys of a batch, one per cycle, and while the batch waits for contexts,
``mac_rx_tready`` is low. A frame behind a batch waits only for the batch's
admission.

The keys of one batch whose bucket is the same form a group. The first key
of a group that does not wait behind a conflict owner (see `Requests on one
key`_) is its leader and reads the bucket. The group's other keys that do
not wait are its followers and take the leader's bucket line instead of
reading it again, which ``BUCKET_SHARED`` counts. A key that waits behind a
conflict owner reads its own bucket when it is served.

1. The leader's bucket read is sent only after the batch's last key has been
   admitted. The shared line is therefore sampled after every key of the
   batch arrived, and it linearizes each follower that answers NOT_FOUND
   from it.
2. When the leader's bucket read completes without error, each follower
   decides that line with its own signature and goes on from its candidates
   as a GET does.
3. Only this first bucket line is shared. A follower's failed attempt, its
   locked path and its retries read its own bucket.
4. When the leader's bucket read fails, or the leader answers without a good
   bucket line (for example at its lifetime limit), every follower that is
   still waiting is released. Each is charged one error restart, as if its
   own bucket read had failed, and reads its own bucket. A follower with no
   error restart left answers ERROR. The failed read itself is counted and
   logged once, for the leader. A released follower counts in
   ``ERR_RECOVERED`` when it answers other than ERROR, and in ``ERR_FAILED``
   when it answers ERROR for want of an error restart.

A follower therefore waits for at most one read of its leader, and every key
keeps the lifetime limit of a single request, counted from its own
admission.

Object cache
~~~~~~~~~~~~

The engine keeps copies of recently read small objects in 128 entries,
direct-mapped by hash bits 6:0. Each entry holds the table, the full hash,
the object's line address and slot size, up to four lines of the object
from line 0, and the admission stamp of the GET that filled it. A GET or a
MULTI_GET key whose table and hash have a valid entry can be answered from
the copy after a single 4-byte read of the object's version, so a hit costs
one host round trip instead of three. A table uses the cache only while its
``TBL_CTRL.CACHE`` bit is set, and the bit is clear at reset.

Hit
^^^

1. Lookup. The cache looks up the table and hash of every admission, in
   parallel with the admission, so a miss costs no latency. A request that
   finds a valid entry of its table and hash is hinted.
2. The engine uses the hint only for a GET or MULTI_GET key that does not
   wait behind a conflict owner (see `Requests on one key`_), and only
   before its first bucket read. A request makes at most one cached attempt.
   A key that waits reads its bucket when served, as without the cache.
3. Copy. The cache checks the entry again (still valid, same table and
   hash, cache bit still set, not expired, and filled by a GET admitted less
   than ``LIFETIME`` cycles ago). If the check fails the attempt is stale at
   once. Otherwise it pins the entry and copies its lines into the request's
   context. An entry that is pinned is never refilled.
4. Revalidate. The copy is judged as the first line of an object read: the
   key matches, the header is sane (value length 1 to 472 bytes, within
   the slot size, and ending in the last copied line), the live bit is set
   and the version v is even. The engine then sends one 4-byte read of the
   version at the copy's line address. No bucket or object read is sent.
5. Decide. The GET is answered OK from the copy when the version read
   returns v, completes less than ``LIFETIME`` cycles after the admission of
   the GET that filled the entry, and the GET's table has not been flushed
   since the GET's own admission. The answer carries the copy's
   value and version v, or v+2 when a read-only lock record of the engine
   excused the read as `GET`_ describes.

Every other outcome of a cached attempt is stale: a failed re-check, a key
mismatch (two keys with one hash), a bad header, another or odd version,
the ``LIFETIME`` limit above, or a flush of the table since the GET's
admission. The last rule matters for a write of ``LIFETIME``: without it, a
copy taken before a write that raises ``LIFETIME`` could be judged against
the new value after host software reused the object's memory under the old
one. A stale attempt is not a failed attempt. The
GET goes on to its bucket read at once, without a backoff, and its retry
budget is untouched. A version read that fails (error status, malformed,
timeout) or is refused is also stale, and it is charged one error restart as
a failed read is. With no error restart left the GET answers ERROR. A stale
GET never goes to an object read of the cached address, because a cached
attempt has no candidates of its own. ``CACHE_STALE`` counts every stale
attempt and ``CACHE_HITS`` every answer from a copy.

A hit is linearizable. The GET that filled the entry saw the object live and
linked at version v with value X, at an instant after its own admission
t\ :sub:`0`. Every later write, move or unlink of the object takes its lock
and changes its version. An unlinked object's memory is not written again
until ``LIFETIME`` cycles after the unlink (host rules 4 and 5), so not
before t\ :sub:`0` + ``LIFETIME``. Versions cannot wrap within that time
(see `Versions`_). A version read that returns v and completes before
t\ :sub:`0` + ``LIFETIME`` therefore shows that the object still held X, live
and linked, when the read sampled it, and that instant lies within the
hit's own lifetime. The hit linearizes at that sample. An engine PUT or
DELETE of the key answered before the hit arrived has its release ahead of
the version read in the ordering table, so the read sees the new version.

Fill
^^^^

An entry is filled only from a clean answer: a GET or MULTI_GET key
answered OK on the optimistic path whose two sampled versions were equal and
even and which no lock record excused. Locked GETs, excused GETs and answers
from the cache never fill. The value must be 1 to 216 bytes (so that it ends
within line 3) and the slot size 1 to 4 lines. An empty value never fills.

As the engine reads the answer's lines from the request data buffer, the
cache takes the same lines, from line 0 to the value's last line, and
records that count as the entry's copied lines. A copy moves exactly those
lines. The slot size is kept apart for the header check. The entry's valid
bit clears at the first line of a fill and is set after the last, so no
lookup or copy sees a partly written entry. A clean answer of a table whose
cache bit is clear when the engine decides it starts no fill and is not
counted. A fill never delays an answer.
It is dropped whole, and ``CACHE_FILL_DROPS`` counts it, when the entry is
pinned by a copy, when the cache's data port is busy with a copy when a line
arrives, or when at its last line the table's cache bit is clear or the
table was flushed since the filling GET was admitted. Otherwise it commits
and ``CACHE_FILLS`` counts it. A fill replaces whatever the entry held.

Flush and expiry
^^^^^^^^^^^^^^^^

Each table has a flush generation. These writes flush the table's entries
in one cycle and step its generation: a ``TBL_CTRL`` write that leaves
ENABLE or CACHE clear, and a write of ``BASE_LO``, ``BASE_HI``, ``GEOMETRY``
or ``REQ_ID``. A write of ``LIFETIME`` flushes every entry and steps every
table's generation. A fill carries the generation of its table at the
GET's admission and commits only if it is still current, so a fill in
flight at a flush never commits. The generation is 16 bits, so a fill
could commit across exactly 65,536 flushes of its table during its GET's
lifetime, and you must not flush a table that often.

An entry expires between 2\ :sup:`30` and 2\ :sup:`31` cycles after the
admission of the GET that filled it, whatever the traffic, so that an entry
of a quiet index cannot outlive a reuse of its object's memory.

Batches
^^^^^^^

A MULTI_GET key that uses its hint is neither leader nor follower of its
group. The leader of a group is the first key that neither waits behind a
conflict owner nor uses a hint, and a group whose other keys all use hints
has no leader. A hinted key whose cached attempt turns stale reads its own
bucket, as a GET does.

Completion-error recovery
~~~~~~~~~~~~~~~~~~~~~~~~~

A read of an attempt fails when a completion for it has a status other than
SC, is malformed, or does not arrive within the completion timeout. Each
failed read is logged, counted and reported by MSI as the error log section
says. The engine then waits until every other read of the request has
returned or timed out, and recovers as below while the request has error
restarts left. An attempt in which several reads failed uses one error
restart. ``ERROR_BUDGET`` sets the error restarts of one request
(default 2). With 0 the first failed read answers ERROR.

.. list-table:: Recovery from a failed read
   :header-rows: 1
   :widths: 35 65

   * - Failed read
     - Next step
   * - Bucket read, other than a DELETE's under the lock
     - After the backoff, the attempt starts again at the bucket read
   * - Object read (either request of a two-request object) or version
       re-read of a GET, or first-line read on the locked path before the
       lock is held
     - After the backoff, the attempt starts again at the object read (the
       first-line read on the locked path) of the same candidate, so that
       both versions are sampled again. One chunk is never read again alone
   * - First-line read of a PUT or DELETE before the lock
     - After the backoff, the request starts again at the bucket read,
       because the object may have been moved in the meantime
   * - Read under the held lock
     - The whole locked read (the object for a GET, the first line for a PUT,
       the bucket for a DELETE) is sent again under the lock, without a
       backoff, when the lease has not expired at the time it would be sent. When it has, the lock is
       released and the request answers ERROR
   * - CAS
     - No recovery: the request answers ERROR without a release, as on the
       locked path

The backoff is the one of the request's latest failed attempt, or of the
first when none has failed. An error restart does not count against
``RETRY_BUDGET`` and is not a failed attempt. When no error restart is left,
the request answers ERROR, after releasing the lock when it holds one.
A restart on the locked path that falls due after the lease has expired
answers BUSY at its CAS, as on the locked path. ``ERR_RECOVERED`` counts the
requests that had at least one error restart and answered with any other
status. ``ERR_FAILED`` counts the requests whose ERROR was caused by a failed
read, because no error restart was left or the lease had expired under the
lock. A request that answers ERROR because of its CAS is counted in neither.
``CPL_ERROR`` and ``CPL_TIMEOUT`` count CAS completions as well as read
completions.

Request lifetime
~~~~~~~~~~~~~~~~

A request may start a step that can write host memory, a CAS, the image
writes of a PUT or the slot clear and flags write of a DELETE, only within
``LIFETIME`` cycles of its admission. Past that limit it answers ERROR
instead of taking its next step, so that no CAS or image write of it reaches
memory that host software may have reused under
host rule 5. The limit applies at these points:

* A CAS is not handed to the transmit queue past the limit. A CAS that waits
  in the engine for non-posted credits when the limit passes is discarded
  and never sent. Only a CAS that the transmit queue had already chosen to
  send, at most three cycles before the limit, still leaves after it.
* The image writes of a PUT do not start past the limit. A PUT that holds the
  lock at that point releases it with the plain write of v+2 and writes no
  image. Image writes that have started are all sent and followed by the
  release, because the held lock keeps host software from unlinking the
  object. The slot clear and flags write of a DELETE are treated as the
  image of a PUT, so past the limit only the release is sent and the DELETE
  answers ERROR.
* At every other step (a verdict, a lock event, the end of the backoff of a
  failed attempt or an error restart, a backoff between CAS requests, which
  ends at the limit, a wake-up in a conflict chain, a bucket line shared by
  its leader) a request past its limit answers ERROR, after
  releasing the lock when it holds one. The one exception is the end of a
  final release that was requested before the limit. The request then
  answers the result it had reached (OK for a PUT whose image was written or
  a DELETE whose slot clear and flags write were sent),
  because its writes are already in the transmit queue.

Reads already sent are waited for, because every tag returns exactly once,
and a lock taken by a CAS sent before the limit is released before the
answer. Such a request counts ``LIFETIME_EXPIRED``, logs ``LIFETIME`` with
an MSI as other errors do, and gives up its conflict entry, so its waiters
are served. It counts in neither ``ERR_RECOVERED`` nor ``ERR_FAILED``.

Requests on one key
~~~~~~~~~~~~~~~~~~~

The engine keeps 256 conflict entries indexed by hash bits 7:0. An operation
that holds or is taking a lock (a PUT, a DELETE or a locked GET) owns its
entry. A PUT or DELETE, conditional or not, owns it from its admission, and a
GET from the end of its retry budget, or from the time the chain serves it
when the entry was owned then. A later GET with the same full hash as the owner, and any
later PUT, DELETE or locked GET that indexes an owned entry, waits in arrival
order. Ownership ends when the owner leaves the
locked path for good, a few cycles after its final release has entered the
transmit queue, or when it answers without holding a lock. A release followed
by a restart does not end it. The waiters are then served in arrival order.
The GETs queued ahead of the next writer start, and that writer becomes the
owner. The engine therefore never contends with itself for a lock.

The admission of a request and the end of ownership are not visible at the
ports, and neither has a bound in cycles. A request with the owner's full hash
whose frame's last beat is taken after that of the owner's frame, and before
the first beat of the owner's answer leaves, may or may not wait. Its count
in ``CONFLICT_WAIT``, its use of a cache hint and the first read of a woken
locked GET are then free. When no request other than the owner is in
flight, a request whose last beat is taken more than 3 cycles before the
completion that decides the owner's last step waits. A request whose last beat is taken at or after the
first beat of the owner's answer does not wait behind that owner, but it
still waits while an earlier request that indexes the same entry is
unanswered.

The waiters that a DELETE's final release wakes start at the bucket read, a
locked GET among them on the locked path. After a DELETE answered OK they find
the key gone unless host software has linked it again. No waiter sends a CAS
to the deleted object unless a new bucket read finds it linked again.

PCIe transaction layer
----------------------

Data layout
~~~~~~~~~~~

Data on both PCIe streams is address-aligned. Byte lane i of a beat carries
the byte whose address modulo 64 is i, and ``be`` marks the lanes that carry
payload. The beats of a TLP cover consecutive 64-byte lines, starting with
the line of its first byte. For a completion the first byte's address is taken
from ``lower_addr``.

A CAS has 32-bit operands at an 8-byte aligned address a, with ``len`` 2. The
compare value is in lanes (a mod 64) to (a mod 64)+3 and the swap value in the
four lanes after them, both little-endian. Its completion is a CplD with
``len`` 1, ``byte_count`` 4 and ``lower_addr`` equal to a[6:0], carrying the
value found in memory in lanes (a mod 64) to (a mod 64)+3. Any other completion to a
CAS (a Cpl, another length, byte count or lower address) is malformed, is
counted in ``CPL_MALFORMED`` and is treated as a CAS error status.

Requests sent by the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Engine requests
   :header-rows: 1
   :widths: 22 10 20 48

   * - Request
     - Type
     - Length
     - Attributes
   * - Bucket read
     - MRd
     - 16 DW
     - Requester ID of the table
   * - Object read
     - MRd
     - 16 DW per line, at most 64 DW, never crossing 256 bytes
     - Requester ID of the table
   * - Version read
     - MRd
     - 1 DW, ``first_be`` 0xF, ``last_be`` 0
     - Requester ID of the table
   * - Lock
     - CAS
     - 2 DW
     - Requester ID of the table
   * - PUT image write
     - MWr
     - Up to 64 DW, never crossing 256 bytes
     - RO set, requester ID of the table
   * - DELETE slot clear
     - MWr
     - 2 DW of zero at the bucket address plus 8 times the slot index,
       ``first_be`` 0xF, ``last_be`` 0xF
     - RO set, requester ID of the table
   * - DELETE flags write
     - MWr
     - 1 DW at object offset 4, ``first_be`` 0x2, ``last_be`` 0, byte 5 is
       0x02
     - RO set, requester ID of the table
   * - Release
     - MWr
     - 1 DW at the object's version
     - RO clear, requester ID of the table
   * - MSI
     - MWr
     - 1 DW
     - RO clear, requester ID equal to ``pcie_completer_id``

IDO is set on a request of a table whose IDO enable bit is set, in builds with
IDO. The engine never sets IDO otherwise.

Tags
~~~~

PCIe reserves the 10-bit tag values whose bits 9 and 8 are both zero, so the
engine never uses them. A read tag has bits 9:8 equal to 01 or 10 (its slot's
generation) and its slot number (0 to 255) in bits 7:0. A lock tag has bits
9:8 equal to 11, a generation count in bits 7:4 and the lock slot in bits 3:0.
The completion timeout of a read or a CAS counts from the cycle in which its
request is taken on the PCIe transmit stream, so time spent waiting in the
engine for credits does not count. A timeout is acted on within 260 cycles
after it expires. When a tag times out, its slot changes generation and stays
out of use for one more timeout period. When a malformed completion ends its
read, the slot changes generation and stays out of use for one timeout
period from that completion. A late completion for such a slot is therefore
recognized as stale, dropped and counted. A completion whose tag is not
pending, or whose generation differs, is stale.

A table whose quarantined read slots number ``QUARANTINE_MAX`` or more sends
no new read, so that one failing table cannot hold every tag. Its reads are
refused without being sent and counted in ``READ_REFUSED``, and the request
recovers as after a failed read of that kind (see `Completion-error
recovery`_), with no error log entry. A refused read counts as a failed read
in ``ERR_RECOVERED`` and ``ERR_FAILED``. Reads already sent can still enter
quarantine, so a table holds at most ``QUARANTINE_MAX`` quarantined slots plus
its reads in flight.

Completions to the engine
~~~~~~~~~~~~~~~~~~~~~~~~~

The link core may deliver the completions of one read in one piece or split at
64-byte address boundaries. The pieces of one read arrive in address order.
Completions of different tags may interleave in any order. ``byte_count`` and
``lower_addr`` follow PCIe. Every status other than SC is an error status,
for reads and CAS alike, and a completion with one ends its read.

A successful completion is malformed when it disagrees with the part of its
read that is still outstanding: ``lower_addr`` is not bits 6:0 of the next
byte expected, ``byte_count`` is not the number of bytes still expected, it
carries no data, or its length exceeds ``byte_count`` or ends short of it at
other than a 64-byte address boundary. A malformed completion is not written
anywhere and ends its read with an error.

The engine takes completions without credit limits and never holds
``pcie_rx_ready`` low outside reset.

Flow control
~~~~~~~~~~~~

A TLP needs one header credit of its class and one data credit per 16 bytes
of payload, rounded up. A CAS needs one non-posted data credit. The link core
releases transmit credits as increments on ``pcie_tx_cred_*``, and no class
has infinite credits. After reset the link core releases its full initial
credits again.

The engine announces its receive buffers after reset as increments on
``pcie_rx_cred_*``: 8 posted header credits, 8 posted data credits, 8
non-posted header credits and 8 non-posted data credits. It releases each
credit again when the request that used it has been processed. The link core
must never send a host request without the credits for it.

Host MMIO
~~~~~~~~~

The registers are in BAR 0 (``pcie_rx_bar_hit`` bit 0), which is 64 KB.

.. list-table:: Host accesses
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Result
   * - 1-DW MRd to BAR 0, any ``first_be``
     - CplD with the register value, ``len`` 1, ``byte_count`` 4
   * - 1-DW MWr to BAR 0
     - Bytes enabled by ``first_be`` written
   * - MRd to BAR 0 at an unmapped offset
     - CplD with zero, error log ``ERR_MMIO``
   * - MWr to BAR 0 at an unmapped or read-only offset
     - Ignored, error log ``ERR_MMIO``
   * - MRd of more than 1 DW, or to another BAR
     - Cpl with status UR, error log ``ERR_MMIO``, ``MMIO_UNSUPP`` counted
   * - MWr of more than 1 DW, or to another BAR
     - Dropped, error log ``ERR_MMIO``, ``MMIO_UNSUPP`` counted

A completion carries the request's tag and requester ID, ``pcie_completer_id``
as completer ID, ``lower_addr`` equal to the address bits 6:0, and the
request's RO bit. It copies the request's IDO bit in builds with IDO.

A host read is answered only after every host write received before it has
been applied, so a read returns the value of the last write before it. It
waits for no write received after it. When completion credits are available
and no engine write older than the completion waits in the transmit queue,
its completion is taken on the PCIe transmit stream within 32 cycles, not
counting cycles with ``pcie_tx_ready`` low, of the cycle the read was taken
on the receive stream. This holds for each of up to eight reads received
back to back, however many writes follow them. Completions to the engine's reads are likewise not delivered ahead
of host writes received before them. Host writes always drain, so this cannot
deadlock.

Ordering table
~~~~~~~~~~~~~~

Every TLP the engine sends passes one queue that enforces the table below,
within the single traffic class it uses. A row is the later TLP and a column
the earlier TLP it may or may not pass. Non-posted requests are MRd and CAS.

.. list-table:: Ordering rules
   :header-rows: 1
   :stub-columns: 1
   :widths: 22 26 26 26

   * - Later \\ earlier
     - Posted
     - Non-posted
     - Completion
   * - Posted
     - Waits, unless the later has RO, or IDO and another ordering ID
     - Passes
     - Passes
   * - Non-posted
     - Waits
     - Waits (free, kept in order)
     - Passes (free)
   * - Completion
     - Waits, unless the later has RO, or IDO and another ordering ID
     - Passes (free)
     - Waits (free, kept in order)

The ordering ID of a request is its requester ID. The ordering ID of a
completion is its completer ID, because PCIe compares a completion's completer
ID with the requester ID of the posted write it would pass. The engine's own
completions therefore never pass a posted write that carries the engine's
completer ID as requester ID. In builds without IDO the ordering IDs are not
compared.

Cells marked free are left open by the requirements. The RTL's choice is
given, and a testbench must accept either order in those cells.

A posted write never waits for a non-posted request or a completion, so a
posted write leaves while older reads and completions wait for credits. This
breaks the classic wait cycle in which reads are stuck behind writes.

Registers
---------

Registers are 32 bits wide. Fields not listed read as zero and ignore writes.
A write takes effect for requests admitted after it. Requests in flight may
use the old or the new value. A request keeps the ``LIFETIME`` of its
admission, so after a write that lowers it host rule 5 counts with the old
value until those requests have answered. A read returns the value after
every earlier write.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x554B0103
     - Engine identifier. Bits 31:16 hold the magic 0x554B, bits 15:8 the
       major and bits 7:0 the minor release number (1 and 3 for release 1.3)
   * - 0x004
     - CTRL
     - RW
     - 0
     - Bit 0 ENABLE: accept frames
   * - 0x008
     - BUILD
     - RO
     - build
     - Bit 0 PUT path built (PUT, DELETE and conditional requests), bit 1
       IDO built, bits 7:4 number of tables
   * - 0x00C
     - CACHE_CAP
     - RO
     - 0x00040080
     - Object cache size. Bits 15:0 hold the entry count (128) and bits
       23:16 the lines per entry (4)
   * - 0x010
     - MAC_LO
     - RW
     - 0
     - Engine MAC address bits 31:0, the last four bytes on the wire
   * - 0x014
     - MAC_HI
     - RW
     - 0
     - Engine MAC address bits 47:32 in bits 15:0, the first byte on the
       wire in bits 15:8
   * - 0x018
     - IP_ADDR
     - RW
     - 0
     - Engine IPv4 address, the first byte on the wire in bits 31:24
   * - 0x01C
     - UDP_PORT
     - RW
     - 7000
     - Engine UDP port in bits 15:0
   * - 0x020
     - CPL_TIMEOUT
     - RW
     - 262144
     - Completion timeout in cycles
   * - 0x024
     - LEASE
     - RW
     - 16384
     - Lock lease in cycles
   * - 0x028
     - BACKOFF_BASE
     - RW
     - 32
     - Base backoff in cycles, bits 15:0, a power of two
   * - 0x02C
     - BACKOFF_MAX
     - RW
     - 4
     - Largest backoff exponent, bits 3:0
   * - 0x030
     - RETRY_BUDGET
     - RW
     - 4
     - Failed optimistic attempts before the locked path, bits 2:0, 1 to 7
       (a write of 0 stores 1)
   * - 0x034
     - ERROR_BUDGET
     - RW
     - 2
     - Error restarts of one request after failed reads, bits 2:0, 0 to 7
   * - 0x038
     - LIFETIME
     - RW
     - 7340032
     - Request lifetime limit in cycles from admission. The reset value
       covers the sum of host rule 5 for the reset values of the other
       registers (7,102,970), rounded up to a multiple of 2\ :sup:`20`. A
       write flushes every cache entry
   * - 0x03C
     - QUARANTINE_MAX
     - RW
     - 32
     - Quarantined read slots of one table at which its reads are refused,
       bits 7:0, 1 to 255 (a write of 0 stores 1)
   * - 0x040
     - MSI_ADDR_LO
     - RW
     - 0
     - MSI address bits 31:2 (bits 1:0 read as zero)
   * - 0x044
     - MSI_ADDR_HI
     - RW
     - 0
     - MSI address bits 63:32
   * - 0x048
     - MSI_DATA
     - RW
     - 0
     - MSI data
   * - 0x04C
     - MSI_CTRL
     - RW
     - 0
     - Bit 0 ENABLE
   * - 0x050
     - ERR_STATUS
     - RW1C
     - 0
     - Bit 0 VALID, bit 1 OVERFLOW
   * - 0x054
     - ERR_CODE
     - RO
     - 0
     - Code of the captured error
   * - 0x058
     - ERR_ADDR_LO
     - RO
     - 0
     - Address of the captured error, bits 31:0
   * - 0x05C
     - ERR_ADDR_HI
     - RO
     - 0
     - Address of the captured error, bits 63:32
   * - 0x060
     - ERR_INFO
     - RO
     - 0
     - Tag or version of the captured error
   * - 0x064
     - ERR_COUNT
     - RO
     - 0
     - Errors reported since reset, saturating

Each table *t* (0 to 7) has a descriptor at 0x100 + 0x20 * t. In the build
with one table, the descriptors of tables 1 to 7 read as zero and ignore
writes.

.. list-table:: Table descriptor
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - +0x00
     - BASE_LO
     - RW
     - 0
     - Base address bits 31:6 (bits 5:0 read as zero). A write of BASE_LO,
       BASE_HI, GEOMETRY or REQ_ID flushes the table's cache entries
   * - +0x04
     - BASE_HI
     - RW
     - 0
     - Base address bits 63:32
   * - +0x08
     - GEOMETRY
     - RW
     - 0
     - log2 of the bucket count, bits 4:0, 0 to 24. A write of 25 to 31
       stores 24, and bits 31:5 are ignored
   * - +0x0C
     - REQ_ID
     - RW
     - 0
     - Requester ID of the table's requests, bits 15:0
   * - +0x10
     - TBL_CTRL
     - RW
     - 0
     - Bit 0 ENABLE, bit 1 PUT enable, bit 2 IDO enable, bit 3 DELETE
       enable, bit 4 CACHE enable (see `Object cache`_). Bits 1 and 3 read
       as zero in builds without the PUT path and bit 2 in builds without
       IDO. A write that leaves bit 0 or bit 4 clear flushes the table's
       cache entries
   * - +0x14
     - INFLIGHT
     - RO
     - 0
     - Requests admitted and not yet answered. Each key of a MULTI_GET
       counts from the batch's descriptor snapshot

Statistics
~~~~~~~~~~

Counter *i* is 48 bits wide at 0x400 + 8 * i, with bits 31:0 at +0 and bits
47:32 at +4. A read of +0 takes a snapshot of bits 47:32, and a read of +4
returns that snapshot, so reading +0 then +4 gives a consistent value while
the counter increments. Counters wrap and are cleared only by reset.

.. list-table:: Counters
   :header-rows: 1
   :widths: 8 24 68

   * - i
     - Name
     - Counts
   * - 0
     - RX_FRAMES
     - Frames received, dropped ones included, a MULTI_GET once
   * - 1-14
     - DROP_*
     - Dropped frames by reason, in the order of the frame checks table
       (RUNT, MAC_ERROR, ETHERTYPE, IP_HEADER, FRAGMENT, DST_MAC, DST_IP,
       PROTOCOL, UDP_PORT, IP_CSUM, UDP_CSUM, LENGTH, MAGIC, KEY_LEN)
   * - 15
     - GET_REQUESTS
     - GET requests that passed the frame checks, also those answered at
       once, and each key of such a MULTI_GET
   * - 16
     - PUT_REQUESTS
     - PUT requests that passed the frame checks, also those answered at once
   * - 17-23
     - RESP_*
     - Responses by status (OK, NOT_FOUND, BUSY, ERROR, TOO_LARGE,
       UNSUPPORTED, BAD_TABLE)
   * - 24
     - ATTEMPT_FAIL
     - Failed attempts, also those of a conditional CAS that found another
       even version
   * - 25
     - KEY_MISMATCH
     - Candidates whose key did not match, before any lock is taken
   * - 26
     - LOCKED_PATH
     - GETs that took the locked path
   * - 27
     - CAS_ISSUED
     - CAS requests sent
   * - 28
     - CAS_FAILED
     - CAS completions without an error that did not take the lock
   * - 29
     - LEASE_EXPIRED
     - Leases that expired
   * - 30
     - CPL_TIMEOUT
     - Completion timeouts
   * - 31
     - CPL_ERROR
     - Completions with an error status
   * - 32
     - CPL_STALE
     - Stale completions dropped
   * - 33
     - TX_FRAMES
     - Response frames sent
   * - 34
     - MMIO_UNSUPP
     - Unsupported host accesses
   * - 35
     - CONFLICT_WAIT
     - Requests that waited behind a conflict owner
   * - 36
     - CPL_MALFORMED
     - Malformed read and CAS completions
   * - 37
     - ERR_RECOVERED
     - Requests that answered other than ERROR after an error restart
   * - 38
     - ERR_FAILED
     - Requests whose ERROR a failed read decided
   * - 39
     - LIFETIME_EXPIRED
     - Requests that answered ERROR at their lifetime limit
   * - 40
     - READ_REFUSED
     - Reads refused because their table's quarantined slots were at
       ``QUARANTINE_MAX``
   * - 41
     - DELETE_REQUESTS
     - DELETE requests that passed the frame checks, also those answered at
       once
   * - 42
     - RESP_MISMATCH
     - VERSION_MISMATCH responses
   * - 43
     - MGET_FRAMES
     - MULTI_GET requests that passed the frame checks, also those answered
       at once
   * - 44
     - MGET_KEYS
     - Keys of those MULTI_GET requests
   * - 45
     - BUCKET_SHARED
     - Bucket lines that a follower took from its leader, each a bucket read
       saved
   * - 46
     - CACHE_HITS
     - GETs and MULTI_GET keys answered OK from a cache copy
   * - 47
     - CACHE_STALE
     - Cached attempts that went on to the bucket read, failed re-checks
       included
   * - 48
     - CACHE_FILLS
     - Cache fills committed
   * - 49
     - CACHE_FILL_DROPS
     - Cache fills started and dropped (pinned entry, busy data port, cache
       bit clear or a flush since the GET's admission)

Counters other than MGET_FRAMES, MGET_KEYS and BUCKET_SHARED count each key
of a MULTI_GET as a GET. A GET answered from the cache counts as a GET
everywhere a GET counts (GET_REQUESTS, RESP_OK).

Error log
~~~~~~~~~

The first error after ``ERR_STATUS.VALID`` was cleared is captured in
``ERR_CODE``, ``ERR_ADDR`` and ``ERR_INFO``. Later errors set
``ERR_STATUS.OVERFLOW``. Every error increments ``ERR_COUNT``. When an error is
captured and ``MSI_CTRL.ENABLE`` is set, the engine sends one MSI.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 8 22 35 35

   * - Code
     - Name
     - Address
     - Info
   * - 1
     - CPL_STATUS
     - Read address
     - Tag
   * - 2
     - CPL_TIMEOUT
     - Read address
     - Tag
   * - 3
     - CAS_TIMEOUT
     - Object address
     - Version the CAS tried to set
   * - 4
     - CAS_STATUS
     - Object address
     - Version the CAS tried to set
   * - 5
     - MMIO
     - Register offset for a BAR 0 access at an unmapped or read-only
       offset, otherwise the request address
     - Write flag (bit 16), BAR hit (bits 15:10) and the request's ``len``
       in DW (bits 9:0)
   * - 6
     - CPL_MALFORMED
     - Read address
     - Tag
   * - 7
     - LIFETIME
     - Object address of the request's latest candidate, or zero before it
       has one. A cached attempt has none
     - Zero

Errors
------

.. list-table:: Error actions
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Action
   * - Malformed, truncated or errored frame, wrong address or port, bad
       checksum
     - Dropped and counted by reason, no response
   * - Request for a disabled or absent table, an opcode not built, or a PUT
       or DELETE that its table does not enable
     - Error response with its status
   * - Read completion with an error status, malformed read completion, or
       read completion timeout
     - The error log records it, and the request recovers as the
       completion-error recovery section says. With no error restart left it
       answers ERROR (after releasing the lock when it holds one)
   * - CAS completion with an error status, malformed CAS completion, or CAS
       timeout, for any request kind
     - The request answers ERROR without a release. The error log records the
       object for host repair
   * - Request past its lifetime limit
     - ERROR, after releasing a held lock without the image of a PUT or the
       slot clear and flags write of a DELETE, as the request lifetime
       section says. The error log records it
   * - Read of a table at its quarantine bound
     - Refused and counted, and the request recovers as after a failed read
   * - Stale completion
     - Dropped and counted
   * - Lease expiry before the lock is held
     - BUSY
   * - Unsupported host access
     - See the host accesses table

Every admitted request gets exactly one response, and every tag and credit
returns exactly once.

Where requests meet
-------------------

.. list-table:: Outcomes of requests on one address or resource
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two GETs on one key
     - Free order. Each returns a value the key held at one instant within its
       own lifetime
   * - Keys of one MULTI_GET
     - Each key on its own, as a GET of it. Each returns a value its key held,
       or its absence, at one instant between the batch's arrival and the
       key's answer. The batch is not atomic, and a key that appears twice
       can be answered from two instants
   * - MULTI_GET and a PUT or DELETE on one of its keys, engine requests
     - As a GET and that PUT or DELETE. A key that waits behind the writer
       reads its own bucket when served, and no other key of the batch waits
       for it
   * - MMIO write to a table's descriptor while a MULTI_GET waits for
       contexts
     - The batch uses the descriptor of its snapshot and already counts in
       INFLIGHT, so the reconfiguration procedure below waits for it
   * - GET and PUT on one key, engine requests
     - Ordered by arrival at the conflict entry when the PUT owns the entry
       when the GET arrives (same full hash), and the GET then returns the PUT's value when the
       PUT answered OK, otherwise the value it finds. A GET
       admitted before the PUT may return the old or the new value
   * - GET and DELETE on one key, engine requests
     - Ordered by arrival at the conflict entry when the GET waits behind the
       DELETE. The GET then answers NOT_FOUND when the DELETE answered OK,
       unless host software linked the key again. A GET admitted before the
       DELETE may return the value or NOT_FOUND
   * - Two writers (PUT or DELETE) on one key, engine requests
     - Applied in arrival order. The second sees the first's result. After a
       DELETE answered OK, a later PUT or DELETE answers NOT_FOUND unless host
       software linked the key again, and a conditional request after a PUT
       compares with the version that the PUT's release wrote
   * - Engine and host writer on one object
     - Serialized by the object's lock. A GET returns a value the object held
       at one instant within the request's lifetime, never a mix
   * - PUT on a key that host software moves or deletes
     - The PUT writes the object it finds live under the lock, or answers
       BUSY after ``RETRY_BUDGET`` failed attempts. It answers NOT_FOUND only
       when a bucket read has no candidate whose key matches
   * - Conditional request and host writer on one object
     - Serialized by the object's lock. The request applies only if the
       version is e when its CAS takes the lock. VERSION_MISMATCH reports an
       even version that the live key held at the request's first-line
       sample
   * - Host delete or move during a conditional CAS
     - The CAS fails. The request never answers from the value the CAS
       returned. It retries after an odd value, and after an even one starts
       again at the bucket read with e, so that it answers NOT_FOUND when the
       key is gone, or decides on the object that now holds the key
   * - Host delete or move during a DELETE
     - The DELETE clears only the slot that links the object whose lock it
       holds, found by line address in a bucket read under that lock. When
       no slot links it, the DELETE releases and starts again at the bucket
       read, and answers NOT_FOUND when the key is gone or deletes the object
       that now holds the key. It never clears a slot that links another
       object
   * - GET answered from the cache and a fill of its entry
     - The copy pins the entry, so a fill that starts while it is pinned is
       dropped. A fill that commits before the copy's re-check replaces the
       entry, and the copy then uses the new fill or finds another key and
       turns stale
   * - GET answered from the cache and a flush of its table
     - A flush at any time between the GET's admission and its decision
       makes the attempt stale
   * - Cache hit and an engine PUT or DELETE of the key
     - A hit admitted after the writer's answer sees the new version and
       turns stale, then reads its bucket behind the writer as any GET. A
       GET that waits behind the writer does not use the cache. A hit
       admitted before the answer may return the old value
   * - Cache hit and a host write, move or unlink of the object
     - The version read sees the changed version, the attempt turns stale,
       and the GET goes on to its bucket read and returns what it finds there
   * - Cache hit and reuse of the object's memory
     - Safe under host rule 5: a version read completing ``LIFETIME`` cycles
       or more after the filling GET's admission is stale, and an entry
       expires within 2\ :sup:`31` cycles
   * - Cache hit and the engine's own read-only lock on the object
     - The lock record excuses the version read, and the hit answers v+2, so
       a conditional request with that version applies
   * - Cache hit and a MULTI_GET group
     - A hinted key takes no part in sharing. The others share their
       leader's bucket line as without the cache
   * - Request that waits for transmit credits or behind a conflict owner
       past its lifetime limit
     - ERROR. No CAS, image write, slot clear or flags write of it is sent
       after the limit, and its waiters are served
   * - MMIO write to a table's descriptor while its requests are in flight
     - Requests admitted before the write may use either the old or the new
       value of each field. Software must disable the table and wait for
       INFLIGHT to reach zero before it changes the base or geometry
   * - Reconfiguring a table in use
     - As above. Responses of requests in flight may be NOT_FOUND or ERROR,
       but each request still gets exactly one response
   * - MMIO read after MMIO write
     - The read returns the written value
   * - Counter read while it increments
     - Reading +0 then +4 gives the value at the time of the +0 read
   * - Tag reused after a timeout
     - The slot stays out of use for one more timeout period and changes
       generation. A late completion for the old tag is dropped as stale
   * - Late completion for a read that timed out or was malformed, and was
       sent again
     - The old tag's completion is dropped as stale and counted
   * - Completion and host write on the receive stream
     - The completion is delivered after the write has been applied
   * - Error and a host read of the error log
     - The error log registers and ``ERR_COUNT`` change up to three cycles
       after the unit that detects the error reports it. A read taken in
       those cycles can return the values from before the error
   * - Host write that clears ``ERR_STATUS.VALID`` in the cycle that an error
       is captured
     - The clear is applied first, so the new error is captured, and it
       raises its own MSI when ``MSI_CTRL.ENABLE`` is set

Reset
-----

``rst_n`` resets all control state of the engine. It must be held low for at
least two cycles. No RAM content is relied on after reset, because every RAM
word is written before it is read. While
``rst_n`` is low, and in the first cycle after it rises, the engine holds every
ready and every valid low and releases no credit. Requests in flight are
dropped without a response. Keys of a MULTI_GET that were answered before the
reset keep their answers, and the others get none. Reset clears every cache
entry and pin, so the first GET after reset misses the cache.

The reset is a transaction-layer reset. The link core follows PCIe's behaviour
on link down. It delivers no completion for a request sent before the reset,
drops the host requests it had delivered, and after the reset both sides
announce their full initial credits again. The first request after reset
therefore finds every tag and credit available.

The MAC follows the same contract on its streams. A reset discards the
transmit frame in progress, and the MAC drops a frame that ends without
``tlast``. The MAC also drops the rest of a receive frame that it had started
to deliver, so that both streams restart at a frame boundary. The engine takes
the first receive beat after reset as the start of a frame.

A PUT or DELETE answered before a reset whose writes had not left the engine
is lost. A reset while the engine holds a lock leaves that object's version
odd. You find such an object by its odd version and a lock that no host
thread holds. When it is unlinked or has its deleted bit set, a DELETE was
cut short. You then clear its slot if it is still linked, and write its flags
byte with the live bit clear and the deleted bit set. In every case you
repair the object by writing the next even version.

A PUT cut short by a reset may have written part of its image, so an odd
object that is still linked and live can hold a mix of its old and new
values. The engine gives no sign of how far the image got. Before you write
the next even version of such an object, write its value whole from your own
copy, or unlink it and mark it not live as host software deletes a key.

Build options
-------------

.. list-table:: Build parameters of ``ukv_top``
   :header-rows: 1
   :widths: 15 12 73

   * - Parameter
     - Default
     - When changed
   * - ``PUT_EN``
     - 1
     - 0: PUT and DELETE requests answer UNSUPPORTED, a conditional PUT as
       any PUT. Release and MSI writes remain
   * - ``IDO_EN``
     - 1
     - 0: IDO is never set and the ordering table ignores ordering IDs
   * - ``TABLES``
     - 8
     - 1: tables 1 to 7 are absent and their requests answer BAD_TABLE

The default build has every feature. The builds with one table or without
IDO keep DELETE and conditional requests. MULTI_GET and the object cache are
in every build, and in
the build with one table a batch to tables 1 to 7 answers BAD_TABLE for each
key. A GET reports its version as `GET`_
says in every build, so after the engine's own read-only lock on v it reports
v+2 in the build without the PUT path as well.
