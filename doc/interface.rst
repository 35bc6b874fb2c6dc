Interface specification
=======================

Sandpoint-HN is one home slice of a directory coherence protocol. It owns an
address-interleaved share of memory, keeps a snoop filter that records which
caching agents hold each of its lines, and puts the accesses to each line into one
order. Caching agents reach it over four credited packet links, memory sits
behind an AXI4 master, I/O masters come in on an AXI4 slave, and software sees
the registers and the error log on APB4. Data forwarded from one cache to
another never passes through the slice.

One source set gives two builds. The build is chosen by the configuration
package (``sph_cfg_pkg``) named in the build's file list, and the widths below
follow from it and from ``sph_pkg``.

.. list-table:: Build parameters
   :header-rows: 1
   :widths: 34 22 22 22

   * - Parameter
     - Package name
     - Large build
     - Small build
   * - Caching agents
     - ``NUM_AGENTS``
     - 32
     - 8
   * - Trackers
     - ``NUM_TRACKERS``
     - 64
     - 16
   * - Back-invalidation slots
     - ``NUM_BI_SLOTS``
     - 4
     - 4
   * - Done-ack entries
     - ``NUM_DONE_ACKS``
     - 16
     - 4
   * - Park entries
     - ``PARK_ENTRIES``
     - 96
     - 24
   * - Snoop filter sets by ways
     - ``SF_SETS``, ``SF_WAYS``
     - 4096 by 16
     - 4096 by 8
   * - Snoop filter banks
     - ``SF_BANKS``
     - 4
     - 2
   * - Sets per bank
     - ``SF_BANK_SETS``
     - 1024
     - 2048
   * - Directory field
     - ``SF_POINTER_MODE``
     - owner pointer with four sharer pointers or a sharer count
     - owner pointer with an 8-bit presence vector
   * - Slices interleaved (select bits)
     - ``SLICE_BITS``
     - 4 (2)
     - 2 (1)
   * - Write-back buffer entries
     - ``WB_ENTRIES``
     - 32
     - 16
   * - Build identifier
     - ``BUILD_ID``
     - 0
     - 1

.. list-table:: Derived widths in bits
   :header-rows: 1
   :widths: 40 24 18 18

   * - Field
     - Package name
     - Large build
     - Small build
   * - Agent number
     - ``AGENT_W``
     - 5
     - 3
   * - Home id
     - ``HID_W``
     - 7
     - 5
   * - Line address
     - ``LINE_ADDR_W``
     - 42
     - 42
   * - Snoop filter tag
     - ``SF_TAG_W``
     - 28
     - 29
   * - Snoop filter way
     - ``WAY_W``
     - 4
     - 3
   * - Transaction tag
     - ``TXN_W``
     - 8
     - 8

A home id names the slice's end of a transaction. Ids 0 to
``NUM_TRACKERS`` - 1 are trackers, the next four are back-invalidation slots
(64 to 67 in the large build, 16 to 19 in the small), and the next
``NUM_DONE_ACKS`` are done-ack entries (68 to 83 and 20 to 23). Agents never
interpret a home id. They copy it from a snoop or a completion into the
answer.


Clock and reset
---------------

The slice has one clock, ``clk_i``, with a target of 480 MHz (2083 ps). It has
one reset, ``rst_ni``, which is active low and asynchronous. Assertion takes
effect at once, and the release is synchronized inside the slice over two
clock edges.

A reset clears the trackers, the park with its kept entries and owed grants,
the queues, buffers and credit counters, and the whole snoop filter. Because
the snoop filter is lost, the slice no longer knows which caches hold its
lines, so all partners must be reset with it: the fabric
endpoints and caches, the memory controller and the I/O masters (AXI requires
the same of the two AXI ports). Resetting the slice alone while its partners
keep running is not supported, because caches would keep copies that the slice
no longer tracks and memory could answer with IDs that are being reused. Lines
held in caches, packets in flight and write-backs not yet accepted by memory
are lost. Memory keeps what was written to it.

While ``rst_ni`` is low, all valid and credit outputs, ``link_up_o``,
``irq_o``, the memory master's valid and ready outputs and the I/O slave's
ready and valid outputs are low.

After the release the snoop filter writes all entries invalid, one set per
bank per cycle, so the sweep takes ``SF_BANK_SETS`` cycles. ``link_up_o`` stays
low until the sweep is done. It rises no earlier than ``SF_BANK_SETS`` cycles
and no later than ``SF_BANK_SETS`` + 16 cycles after the first rising edge of
``clk_i`` with ``rst_ni`` high, which is 1040 cycles in the large build and
2064 in the small.

While ``link_up_o`` is low, partners send nothing on any link and hold no
credits. The slice captures nothing from its link inputs, returns no credits,
starts no AXI transaction and keeps the I/O slave's ready outputs low. A
transfer offered in the first cycle after reset, or at any time before
``link_up_o`` rises, is not accepted and counts as a partner error. When
``link_up_o`` rises, both sides of each link count credits from zero, as
described under `Links and credits`_.

The APB port works during the sweep, so software can read the status register
while ``link_up_o`` is still low. An APB access that starts while the internal
reset is still asserted gets wait states (``apb_pready_o`` low) until the
register block is out of reset.


Links and credits
-----------------

The slice has one port for each of its six links, and the fabric carries flits
between these ports and all agents. The agent fields (``src`` and ``dst``)
identify the agent at the other end. Inbound links are request, response in and
data in. Outbound links are snoop, response out and data out.

A flit is transferred in a cycle when its valid signal is high at the rising
edge. A link has no ready signal. Instead the sender holds a credit count, sends
a flit only while the count is above zero, and spends one credit per flit. The
receiver returns a credit by driving its credit signal high for one cycle, and
returns at most one credit per cycle. A credit seen at an edge can be spent from
the next cycle on.

After ``link_up_o`` rises, the slice returns 8 credits on each inbound link
(``REQ_LINK_DEPTH``, ``RSP_LINK_DEPTH`` and ``DAT_LINK_DEPTH``), within 16
cycles. A partner returns the depth of its buffer on each outbound link,
which must be between 1 and 31 flits and at least 2 on the data link. After the
initial credits, a credit comes back each time the receiver frees a buffer
place. A flit sent without a credit is a partner error, and the slice's
behaviour after one is undefined.

The fabric gives no ordering. Two packets on one link between the same pair of
endpoints can pass each other, and so can packets on different links. A data
packet is two flits, beat 0 with bytes 0 to 31 of the line and then beat 1 with
bytes 32 to 63, and no flit of another packet goes between them on a link. The
slice starts an outbound data packet only with two credits and sends beat 1 in
the cycle right after beat 0. A partner may leave idle cycles between the beats
it sends. Bytes are little endian within a beat (byte 0 in ``data[7:0]``).

The slice never refuses a flit for which it gave a credit, and it reserves
space for each answer and data packet before asking for it. Partners in turn
must accept all flits on the outbound links and return outbound credits
without waiting for their own requests.


Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni``. Flit widths are in
`Flit formats`_.

.. list-table:: Clock, reset and status
   :header-rows: 1
   :widths: 26 10 12 12 40

   * - Port
     - Dir
     - Large
     - Small
     - Use
   * - ``clk_i``
     - in
     - 1
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - 1
     - Asynchronous reset, active low
   * - ``slice_id_i``
     - in
     - 2
     - 1
     - Slice number, the line-address bits that select this slice. Must be
       stable while ``rst_ni`` is high. Used to rebuild the addresses of
       victims and error records.
   * - ``link_up_o``
     - out
     - 1
     - 1
     - Links may carry flits and credits
   * - ``irq_o``
     - out
     - 1
     - 1
     - Level interrupt from the error log

.. list-table:: Agent links
   :header-rows: 1
   :widths: 26 10 12 12 40

   * - Port
     - Dir
     - Large
     - Small
     - Use
   * - ``req_valid_i``
     - in
     - 1
     - 1
     - Request flit present
   * - ``req_flit_i``
     - in
     - 194
     - 192
     - ``req_flit_t``
   * - ``req_credit_o``
     - out
     - 1
     - 1
     - Request link credit
   * - ``snp_valid_o``
     - out
     - 1
     - 1
     - Snoop flit present
   * - ``snp_flit_o``
     - out
     - 77
     - 69
     - ``snp_flit_t``
   * - ``snp_credit_i``
     - in
     - 1
     - 1
     - Snoop link credit
   * - ``rsp_in_valid_i``
     - in
     - 1
     - 1
     - Inbound response flit present
   * - ``rsp_in_flit_i``
     - in
     - 17
     - 13
     - ``rsp_in_flit_t``
   * - ``rsp_in_credit_o``
     - out
     - 1
     - 1
     - Inbound response link credit
   * - ``rsp_out_valid_o``
     - out
     - 1
     - 1
     - Outbound response flit present
   * - ``rsp_out_flit_o``
     - out
     - 64
     - 60
     - ``rsp_out_flit_t``
   * - ``rsp_out_credit_i``
     - in
     - 1
     - 1
     - Outbound response link credit
   * - ``dat_in_valid_i``
     - in
     - 1
     - 1
     - Inbound data flit present
   * - ``dat_in_flit_i``
     - in
     - 323
     - 319
     - ``dat_in_flit_t``
   * - ``dat_in_credit_o``
     - out
     - 1
     - 1
     - Inbound data link credit
   * - ``dat_out_valid_o``
     - out
     - 1
     - 1
     - Outbound data flit present
   * - ``dat_out_flit_o``
     - out
     - 324
     - 320
     - ``dat_out_flit_t``
   * - ``dat_out_credit_i``
     - in
     - 1
     - 1
     - Outbound data link credit

The memory master and the I/O slave have the same widths in both builds: 6-bit
IDs, 48-bit addresses, 256-bit data and 32-bit write strobes.

.. list-table:: Memory, AXI4 master
   :header-rows: 1
   :widths: 30 10 10 50

   * - Port
     - Dir
     - Width
     - Value or use
   * - ``m_axi_awid_o``
     - out
     - 6
     - Write-back buffer entry, 0 to ``WB_ENTRIES`` - 1
   * - ``m_axi_awaddr_o``
     - out
     - 48
     - Line address times 64
   * - ``m_axi_awlen_o``
     - out
     - 8
     - 1 (two beats)
   * - ``m_axi_awsize_o``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awcache_o``
     - out
     - 4
     - 4'b0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot_o``
     - out
     - 3
     - 3'b000
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - All ones, except as noted under `Memory side`_
   * - ``m_axi_wlast_o``
     - out
     - 1
     - High on beat 1
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_bid_i``, ``m_axi_bresp_i``
     - in
     - 6, 2
     - Write response
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1, 1
     - Write response handshake
   * - ``m_axi_arid_o``
     - out
     - 6
     - Tracker number
   * - ``m_axi_araddr_o``
     - out
     - 48
     - Line address times 64
   * - ``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``
     - out
     - 8, 3, 2
     - 1, 5 and 1, as for writes
   * - ``m_axi_arcache_o``, ``m_axi_arprot_o``
     - out
     - 4, 3
     - 4'b0011 and 3'b000
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``m_axi_rid_i``, ``m_axi_rdata_i``
     - in
     - 6, 256
     - Read data
   * - ``m_axi_rresp_i``, ``m_axi_rlast_i``
     - in
     - 2, 1
     - Read response and last beat
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1, 1
     - Read data handshake

.. list-table:: I/O masters, AXI4 slave
   :header-rows: 1
   :widths: 40 10 12 38

   * - Port
     - Dir
     - Width
     - Use
   * - ``s_axi_awid_i``, ``s_axi_awaddr_i``
     - in
     - 6, 48
     - Write address
   * - ``s_axi_awlen_i``, ``s_axi_awsize_i``, ``s_axi_awburst_i``
     - in
     - 8, 3, 2
     - Write burst
   * - ``s_axi_awuser_i``
     - in
     - 6
     - Stash hint (``io_awuser_t``), bit 5 requests a stash and bits 4:0
       name the target agent, see `Stashing`_
   * - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axi_wdata_i``, ``s_axi_wstrb_i``, ``s_axi_wlast_i``
     - in
     - 256, 32, 1
     - Write data
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axi_bid_o``, ``s_axi_bresp_o``
     - out
     - 6, 2
     - Write response
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axi_arid_i``, ``s_axi_araddr_i``
     - in
     - 6, 48
     - Read address
   * - ``s_axi_arlen_i``, ``s_axi_arsize_i``, ``s_axi_arburst_i``
     - in
     - 8, 3, 2
     - Read burst
   * - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axi_rid_o``, ``s_axi_rdata_o``
     - out
     - 6, 256
     - Read data
   * - ``s_axi_rresp_o``, ``s_axi_rlast_o``
     - out
     - 2, 1
     - Read response and last beat
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1, 1
     - Read data handshake

.. list-table:: Registers, APB4
   :header-rows: 1
   :widths: 30 10 10 50

   * - Port
     - Dir
     - Width
     - Use
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address, bits 1:0 ignored
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1, 1, 1
     - Transfer control
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte strobes of a write
   * - ``apb_pprot_i``
     - in
     - 3
     - Not checked
   * - ``apb_pready_o``
     - out
     - 1
     - High in the access phase unless the register block is in reset
   * - ``apb_prdata_o``, ``apb_pslverr_o``
     - out
     - 32, 1
     - Read data and error


Addresses
---------

A byte address has 48 bits, and the line address is the byte address shifted
right by 6 (42 bits). Flits carry line addresses. The snoop filter
splits it as below. The set is spread over the banks by its low bits.

.. list-table:: Line address fields
   :header-rows: 1
   :widths: 28 36 36

   * - Field
     - Large build
     - Small build
   * - Slice select
     - line bits 1:0 (byte bits 7:6)
     - line bit 0 (byte bit 6)
   * - Set index, 12 bits
     - line bits 13:2
     - line bits 12:1
   * - Bank (low set bits)
     - line bits 3:2
     - line bit 1
   * - Tag
     - line bits 41:14 (28 bits)
     - line bits 41:13 (29 bits)

The fabric routes to the slice only the lines whose select bits name it, so we
neither check nor store those bits. A line with other select bits
would alias to the line with the same set and tag, so sending one is a partner
error. The slice echoes the full line address of a request in all flits of the
transaction.


Flit formats
------------

Each flit is a packed struct from ``sph_pkg``. Fields are listed from the most
significant end. A field that a message does not use carries no meaning, and
the receiver ignores it.

.. list-table:: Request flit, ``req_flit_t`` (194 bits large, 192 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 3
     - 3
     - ``req_op_e``
   * - ``src``
     - 5
     - 3
     - Requesting agent
   * - ``txn``
     - 8
     - 8
     - Agent's own transaction tag, echoed by the slice
   * - ``resend``
     - 1
     - 1
     - Set on a request sent again after a retry and a resend grant
   * - ``line``
     - 42
     - 42
     - Line address
   * - ``atomic_op``
     - 2
     - 2
     - ``atomic_op_e`` (atomic only)
   * - ``atomic_wide``
     - 1
     - 1
     - 1 for an 8-byte operand, 0 for 4 bytes (atomic only)
   * - ``atomic_word``
     - 4
     - 4
     - Operand offset in 4-byte units (atomic only)
   * - ``operand``
     - 64
     - 64
     - Addend or new value (atomic only)
   * - ``compare``
     - 64
     - 64
     - Compare value (compare-swap only)

.. list-table:: Snoop flit, ``snp_flit_t`` (77 bits large, 69 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 3
     - 3
     - ``snp_op_e``
   * - ``dst``
     - 5
     - 3
     - Snooped agent
   * - ``hid``
     - 7
     - 5
     - Home id to echo in the answer
   * - ``ack_hid``
     - 7
     - 5
     - Home id that the requester's done-ack must carry (forwards only). The
       owner copies it into the forwarded data flit.
   * - ``line``
     - 42
     - 42
     - Line address
   * - ``requester``
     - 5
     - 3
     - Agent that gets forwarded data (forwards only)
   * - ``requester_txn``
     - 8
     - 8
     - Requester's tag for the forwarded data (forwards only)

.. list-table:: Inbound response flit, ``rsp_in_flit_t`` (17 bits large, 13 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 2
     - 2
     - ``rin_op_e``
   * - ``src``
     - 5
     - 3
     - Answering agent
   * - ``hid``
     - 7
     - 5
     - Home id from the snoop or the completion
   * - ``state``
     - 3
     - 3
     - ``state_e``, see `Messages`_

.. list-table:: Outbound response flit, ``rsp_out_flit_t`` (64 bits large, 60 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 2
     - 2
     - ``rout_op_e``
   * - ``dst``
     - 5
     - 3
     - Receiving agent
   * - ``txn``
     - 8
     - 8
     - Tag of the answered request, drop or flush (not used in a resend grant)
   * - ``hid``
     - 7
     - 5
     - Home id for the done-ack (upgraded only)
   * - ``line``
     - 42
     - 42
     - Line address (not used in a resend grant)

.. list-table:: Outbound data flit, ``dat_out_flit_t`` (324 bits large, 320 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 2
     - 2
     - ``dout_op_e``
   * - ``dst``
     - 5
     - 3
     - Requester
   * - ``txn``
     - 8
     - 8
     - Requester's tag
   * - ``hid``
     - 7
     - 5
     - Home id for the done-ack
   * - ``state``
     - 3
     - 3
     - Granted state (I for atomic-old)
   * - ``line``
     - 42
     - 42
     - Line address
   * - ``beat``
     - 1
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - ``data``
     - 256
     - 256
     - Line data

.. list-table:: Inbound data flit, ``dat_in_flit_t`` (323 bits large, 319 small)
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Large
     - Small
     - Meaning
   * - ``op``
     - 1
     - 1
     - ``din_op_e``
   * - ``src``
     - 5
     - 3
     - Sending agent
   * - ``txn``
     - 8
     - 8
     - Agent's tag for a flush (not used in snoop-data)
   * - ``hid``
     - 7
     - 5
     - Home id from the snoop (not used in a flush)
   * - ``state``
     - 3
     - 3
     - Dropped state for a flush, state held at the snoop for snoop-data
   * - ``line``
     - 42
     - 42
     - Line address
   * - ``beat``
     - 1
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - ``data``
     - 256
     - 256
     - Line data

An owner that forwards data to a requester uses the outbound data format on its
data link, and the fabric delivers it to the requester. The slice's
``dat_out`` port carries only fills and atomic-old packets.


Messages
--------

Agents hold a line in one of five states. The owner is the one agent in M, O or
E, and it is the only agent that forwards data. M and O are dirty, and E and S
are clean. A line with no owner is clean in memory. E can turn into M silently,
so the slice never knows whether an owner is dirty and always asks it.

.. list-table:: Cache states, ``state_e``
   :header-rows: 1
   :widths: 15 15 70

   * - State
     - Code
     - Meaning
   * - I
     - 0
     - No copy
   * - S
     - 1
     - Clean copy, others may hold copies
   * - E
     - 2
     - Owner, clean and alone, may be written silently (becomes M)
   * - O
     - 3
     - Owner, dirty, others may hold S copies
   * - M
     - 4
     - Owner, dirty and alone

.. list-table:: Message set
   :header-rows: 1
   :widths: 16 18 10 56

   * - Link
     - Message
     - Code
     - Meaning
   * - request
     - fetch-shared
     - 0
     - Get S, or E when no other agent holds the line. Sent from I.
   * - request
     - fetch-owned
     - 1
     - Get M. Sent from I.
   * - request
     - upgrade
     - 2
     - Get M while holding S or O
   * - request
     - drop
     - 3
     - An S or E copy is dropped, no data
   * - request
     - atomic
     - 4
     - Add, swap or compare-swap at the slice, sent from any state
   * - data in
     - flush
     - 0
     - An M or O copy is dropped, with its data
   * - data in
     - snoop-data
     - 1
     - Data answering recall, recover or copy
   * - snoop
     - forward-shared
     - 0
     - Owner sends S data to the requester
   * - snoop
     - forward-owned
     - 1
     - Owner sends M data to the requester and invalidates
   * - snoop
     - kill
     - 2
     - Holder invalidates
   * - snoop
     - kill-all
     - 3
     - Count-mode broadcast kill
   * - snoop
     - recall
     - 4
     - Holder invalidates, an owner sends its data to the slice
   * - snoop
     - recover
     - 5
     - Broadcast after a lost directory field, answered like recall
   * - snoop
     - copy
     - 6
     - Owner sends a copy of its data to the slice and keeps its state
   * - snoop
     - stash
     - 7
     - Offer of a line that an I/O master has written, answered with
       stash-accept or a snoop-ack
   * - response in
     - snoop-ack
     - 0
     - Answer without data. ``state`` is the state held when the snoop
       arrived (I for no copy).
   * - response in
     - forward-done
     - 1
     - Data was forwarded. ``state`` is the forwarder's new state (O, S, or I
       after forward-owned).
   * - response in
     - done-ack
     - 2
     - The requester has its whole completion. ``state`` is not used.
   * - response in
     - stash-accept
     - 3
     - The target of a stash snoop takes the line. ``state`` is I.
   * - response out
     - upgraded
     - 0
     - Upgrade done without data
   * - response out
     - drop-ack
     - 1
     - Answers a drop or a flush
   * - response out
     - retry
     - 2
     - Request refused, the park is full
   * - response out
     - resend
     - 3
     - Resend grant, a park entry is kept for one resent request of ``dst``
   * - data out
     - fill
     - 0
     - Line data with the granted state (S, E or M)
   * - data out
     - atomic-old
     - 1
     - The line as it was before an atomic
   * - data out
     - forward
     - 2
     - Owner to requester, never through the slice

Request codes 5 to 7 are unused. The atomic operations are add
(0), swap (1) and compare-swap (2), and code 3 is unused.

The answer to a snoop is a snoop-ack, a forward-done, a snoop-data packet or,
for a stash snoop only, a stash-accept, and exactly one of them is sent per
snoop. An answer whose ``state`` is other
than I comes from a holder and is called a holder answer below. The tables in
`Agent rules`_ say which answer each state gives.


Agent rules
-----------

Caches must follow these rules, and the testbench agents do. The slice relies
on them and does not check them all.

#. An agent has at most one transaction per line in flight, evictions
   included. A transaction runs from the request (or flush) until its
   completion or drop-ack has arrived and its done-ack has been sent.
#. Evictions are never silent. S and E copies are dropped with drop, M and O
   copies with flush, and the line is eviction-pending until its drop-ack
   arrives.
#. Snoops are always accepted and never wait for the agent's own requests.
#. Every snoop is answered exactly once, whatever the agent's state. An agent
   without a copy answers snoop-ack with I.
#. An eviction-pending agent holds its answer to a snoop of that line until
   the drop-ack arrives, and then answers snoop-ack with I.
#. A snoop that finds the agent with its own request pending on the line is
   answered from the agent's current stable state. An S holder with an upgrade
   pending that is killed invalidates, answers, and later takes a fill in M.
   An O holder with an upgrade pending that gets forward-shared forwards and
   stays in O, so its upgrade is still served as one from the owner.
#. An upgrade is sent only from S or O. The answer is upgraded when the agent
   still holds its copy at the slice's decision, and otherwise a fill in M or a
   forward in M from the owner.
   The agent accepts either.
#. Resend grants are counted and kept, whether they arrive before or after the
   retry they answer. An agent resends a refused request (with ``resend`` set)
   only while it holds both a retry and a grant, and then spends one of each.
   It may pick any of its refused requests. A resent request is never refused.
   A refused upgrade whose copy is killed before its resend is resent as
   fetch-owned.
#. The requester sends done-ack, with the completion's home id, once it has
   the whole completion (both beats of a data packet).
#. A stash snoop is accepted only when the agent has no transaction on the
   line and can take the fill without waiting on anything. No transaction
   means no request for the line that is not yet completed (one that is
   parked or waiting at the slice, or refused and waiting for its resend
   grant, included) and no eviction pending. Otherwise the agent declines
   with snoop-ack I, and it may also decline at will. From the accept until
   the fill has arrived and its done-ack is sent, the stash is the agent's
   transaction on that line (rule 1). An agent with an eviction of the line
   pending holds its answer until the drop-ack, as rule 5 says, and then
   answers as for a fresh stash snoop.

.. list-table:: Snoop answers by the state held when the snoop arrives
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Snoop
     - M
     - O
     - E
     - S or I
   * - forward-shared
     - forward S data, forward-done O, keep O
     - forward S data, forward-done O, keep O
     - forward S data, forward-done S, keep S
     - snoop-ack, keep state
   * - forward-owned
     - forward M data, forward-done I, go to I
     - same as M
     - same as M
     - snoop-ack, go to I
   * - kill, kill-all
     - snoop-ack M, go to I
     - snoop-ack O, go to I
     - snoop-ack E, go to I
     - snoop-ack, go to I
   * - recall, recover
     - snoop-data M, go to I
     - snoop-data O, go to I
     - snoop-data E, go to I
     - snoop-ack, go to I
   * - copy
     - snoop-data M, keep M
     - snoop-data O, keep O
     - snoop-data E, keep E
     - snoop-ack, keep state

A snoop-ack carries the state held (S or I) in the last column. The slice sends
forward snoops only to the agent it records as owner, so a forward that finds S
or I means the owner has dropped its copy in the meantime. A forward flit
carries ``op`` = forward, ``dst`` and ``txn`` from the snoop's ``requester`` and
``requester_txn``, the snoop's ``ack_hid``, the granted state (S or M) and the line.

A stash snoop is not in the table, because the slice sends it only to an agent
that holds no copy of the line by the slice's records and owes the slice no
other answer on it. The agent answers it under rule 10.

The slice takes an answer only of a kind that the table gives for the snoop.
A forward-done is taken only from a forward target. Snoop-data is taken only
from a recall, copy or recover target, and not from one whose eviction of the
line the snoop's tracker or slot absorbed before the packet arrived, because
that agent has no copy left and answers snoop-ack I (rule 5). The target of a
copy is the exception, since it keeps its line and may evict it right after
sending its copy, so its flush can arrive first. Any other answer is dropped
and logged as unexpected (see `Protocol and bus errors`_) and does not count
as the agent's answer. For example, a forward-done from a kill target of a
fetch-owned is logged, and the transaction ends on that agent's snoop-ack.


Home behaviour
--------------

Requests are served one at a time per line, in the order they pass the
slice's address hazard unit. The slice looks up the line's directory entry and
decides from it what to send. While the transaction runs, the line is busy and
the tracker keeps the live directory state, which it writes back to the snoop
filter once at the end. A request that finds the line busy waits in that line's
wait list. Requests for different lines run in parallel, up to one per tracker.

A directory entry records an owner (or none) and the sharers. In the small
build the sharers are an exact 8-bit presence vector. In the large build they
are up to four sharer pointers, and past four sharers the entry enters count
mode, which keeps the owner pointer and the number of sharers but not who they
are. Count mode is described below the table.

.. list-table:: Requests by directory state
   :header-rows: 1
   :widths: 14 20 36 14 16

   * - Request
     - Directory at the decision
     - Slice action
     - Requester ends in
     - Directory after
   * - fetch-shared
     - no owner, no sharers
     - fill E from memory
     - E
     - owner = requester
   * - fetch-shared
     - sharers, no owner
     - fill S from memory
     - S
     - requester added as sharer
   * - fetch-shared
     - owner, with or without sharers
     - forward-shared to the owner, memory data dropped
     - S (forwarded)
     - requester added as sharer. After forward-done S the old owner becomes a
       sharer and no owner is left.
   * - fetch-owned
     - no owner, no sharers
     - fill M from memory
     - M
     - owner = requester, no sharers
   * - fetch-owned
     - owner, no sharers
     - forward-owned to the owner, memory data dropped
     - M (forwarded)
     - owner = requester, no sharers
   * - fetch-owned
     - sharers, no owner
     - kill each sharer, fill M from memory once all answers are in
     - M
     - owner = requester, no sharers
   * - fetch-owned
     - owner and sharers
     - recall the owner, kill each sharer, fill M with the recalled data once
       all answers are in
     - M
     - owner = requester, no sharers
   * - upgrade
     - requester is a sharer
     - kill the other holders, the owner included, then upgraded
     - M (own data)
     - owner = requester, no sharers
   * - upgrade
     - requester is the owner
     - kill the other sharers only, never snoop the requester, then upgraded
     - M (own data)
     - owner = requester, no sharers
   * - upgrade
     - requester not listed
     - served as fetch-owned on the same state
     - M (fill or forwarded)
     - owner = requester, no sharers
   * - atomic
     - any
     - see `Atomics`_
     - I
     - no owner, no sharers
   * - I/O read, I/O write
     - any
     - see `I/O bridge`_
     - not cached
     - unchanged for a read, no owner and no sharers for a write

The granted state is fixed at the decision. A fetch-shared gets E only when
the directory, with the evictions absorbed so far applied, shows no owner and
no sharer. A requester can therefore get S and still be the only holder, when
the other copies were dropped after the decision. When the owner turns out to
have dropped its copy before a forward (see `When operations meet`_), the slice
sends the fill itself with the state decided, S for a fetch-shared. Memory
data for a request that ends with a forward is dropped, and a fill that
follows an owner's recall carries the recalled data.

Sharer count mode
~~~~~~~~~~~~~~~~~

In the large build, an exact entry that would list a fifth sharer enters count
mode with a count of five. Further sharers raise the count, and drops of
sharers lower it. The owner pointer stays exact. The entry leaves count mode
when an exclusive owner is installed (fetch-owned or upgrade), or when the count
reaches zero, after which the entry holds only the owner or is invalid. The
small build never uses count mode. The idea comes from the copy count of
"A Cache Coherency Scheme for an Asynchronous Packet-Switched Shared Memory
Multiprocessor" (section 2.1), where the owning cache keeps the count and
replacements send decrement notices. Here the count lives in the directory,
and drops play the part of those notices.

A fetch-shared lists its requester from the decision, and an old owner that
answers forward-done S is listed from that answer. For example, with agents 0
to 3 sharing a line and agent 4 sending fetch-shared, the entry is in count
mode with a count of five from the decision. A drop from agent 0 absorbed after
the decision lowers the count to four and the entry stays in count mode, so the
next fetch-owned sends kill-all. The same drop absorbed before the decision is
applied to the lookup result, and the entry ends with four sharer pointers.

In count mode the slice cannot tell which agents hold S, so an invalidation goes
out as kill-all to every agent except the owner and, for a fetch-owned, the
requester. All targets answer, and only holders
answer with a state other than I. The owner is snooped by pointer as in the
exact modes (recall when data is needed).

.. list-table:: Count-mode requests
   :header-rows: 1
   :widths: 18 46 36

   * - Request
     - Slice action
     - Requester gets
   * - fetch-shared
     - as in the exact modes, count raised by one
     - S
   * - fetch-owned
     - recall the owner if there is one, kill-all to every other agent but the
       requester
     - fill M
   * - upgrade, requester is the owner
     - kill-all to every agent but the requester
     - upgraded
   * - upgrade, requester not the owner
     - recall the owner if there is one, kill-all to every other agent, the
       requester included
     - fill M, always with data

The requester's completion goes out once exactly *count* holder answers are in,
together with the owner's answer if the owner was snooped, and, for an upgrader
that was itself a target, its own answer. An eviction absorbed from a target
that still owes its answer counts as one holder answer. We keep the line busy
until every target has answered, so no broadcast snoop outlives its
transaction. For example, with agents 0 to 5 sharing a line (count 6) and agent
7 sending fetch-owned, 31 kill-all snoops go out, and the fill leaves after the
sixth holder answer, while the answers of the 25 non-holders may still be on
their way.

Completion and release
~~~~~~~~~~~~~~~~~~~~~~

Every fetch-shared, fetch-owned, upgrade and atomic ends with exactly one
completion to the requester: a fill, a forward from the owner, upgraded or
atomic-old. The requester answers it with done-ack. A drop or a flush gets a
drop-ack and no done-ack.

The done-ack carries the home id of the completion it answers: the ``hid`` of
a fill, upgraded or atomic-old flit, or for a forward the snoop's ``ack_hid``,
which the owner copied into the forwarded data. That id is a done-ack entry
when one was free in the cycle the completion or the forward snoop started on
its link, and the tracker otherwise. The slice offers each link at most one
entry a cycle, so a forward snoop can name its tracker while one entry is
free, and an upgraded while up to two are free. A fill from the slice that
replaces a forward (because the owner answered that it had no copy) goes out
only after that answer and carries the forward's name, so every transaction
has exactly one name.

A tracker writes the line's snoop filter entry once the outcome is final:
every snoop answer is in, the data source is settled, any memory write it owes
has its response, and the completion has started on its link, whatever its
kind. It does not wait for the done-ack. When its message named a done-ack
entry, the tracker hands the line to that entry once its write is in the snoop
filter and the last beat of its fill has left, and the tracker is freed once
any memory read it issued has returned. The entry keeps the line busy until the done-ack is in, and a
done-ack that arrives before the hand-off is kept until then. When its message
named the tracker, the tracker waits for the done-ack itself.

A line whose dirty data must reach memory (an atomic, an I/O write, or a
recover as under `Errors`_) is kept busy until that data is in the write-back
buffer. The line is released when the done-ack and every snoop answer are in
and the entry is written. The oldest waiter on the line becomes active in the
cycle the line is released, so a new request cannot slip in ahead of it. While
a done-ack entry holds a line, its snoop filter entry is final, so a drop or
flush of that line is handled as for an idle line (this includes the
requester's own eviction overtaking its done-ack).

Parked requests and retries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Requests (fetch-shared, fetch-owned, upgrade and atomic) take trackers in the
order in which they arrive on the request link. A request that cannot take a
tracker in its cycle, because none is free or because earlier requests are
already waiting, is placed at the tail of the park, a queue of
``PARK_ENTRIES`` requests. The park's head takes a tracker as soon as one is
free. A parked request gets no message, and its link credit comes back as for
any accepted request, so its agent sees the park only as a longer latency. At
an idle slice the park is empty and a request goes on at once, with the
latencies of `Performance targets`_.

The request lane passes one request a cycle, chosen in this order:

#. a request woken from a line's wait list
#. the park's head or an access of the I/O bridge, in turn when both wait
#. a request straight from the request link, only while no request is parked

The park adds no idle cycle of its own. The request lane, the park's head
included, waits while a snoop filter bank has no room for its lookup, as when
requests flood one set, so the park can then fill and a request be refused
while trackers are free. In every other cycle in which a tracker is free and
the lane passes neither a woken request nor a bridge access, the park's head
goes if there is one. For example, with every tracker busy and
requests A, B and C parked in that order, the next three trackers to free
serve A, B and C. A request D that arrives meanwhile joins the park behind C,
even when a tracker is free in its cycle.

A request is refused with retry only when every park entry holds a request or
is kept for a resend grant. For each retry the slice later sends exactly one
resend grant to the same agent. Whenever a grant is owed and an entry is
neither holding a request nor kept, the slice keeps that entry and sends the
grant, round robin over the agents that are owed one. An entry that frees
while a grant is owed therefore goes to the grant and never to a new request.
Trackers are never kept for a grant.

A resent request (``resend`` set) takes the entry kept for its agent and joins
the park's tail. When no request is parked and a tracker is free, it goes
straight on instead, and its kept entry becomes free for the next owed grant.
A resent request is never refused, so no request is retried twice. The slice
checks ``resend`` as the request is admitted. A resend from an agent that
holds no unused grant is a protocol error (see `Protocol and bus errors`_).

A resend with an unused op code from an agent that holds an unused grant is
also a protocol error. It spends the grant, its kept entry becomes free for
the next owed grant, and it is dropped and logged once as an unused op code.
The slice sends nothing back for it and owes the agent no further grant. For
example, if agent 5 holds one grant and resends with op code 6, one class 3
event with agent 5 and the flit's line is logged, the request credit comes
back, and the entry that was kept for agent 5 can take the next grant owed to
any agent.

Drops and flushes are never parked or refused and never take a tracker. The
I/O bridge takes no part in retries and grants. It is never refused and never
granted, and it waits at the request lane for its turn (see `I/O bridge`_).

Speculative reads
~~~~~~~~~~~~~~~~~

A fetch-shared, fetch-owned, atomic, I/O read or stashed partial I/O write (see
`Stashing`_) that arrives at an idle line with no
write-back of that line pending issues a memory read before its lookup, when
speculative reads are enabled (the default). The slice may also issue one for
a request woken from a wait list. If the lookup then finds an owner, or a
flush supplies the data, the read's data is dropped when it returns. A
speculative read that has not gone on AR when the lookup finds an owner may be
cancelled. It then counts in neither ``CNT_MEM_READS`` nor
``CNT_SPEC_DROPPED``.


Memory side
-----------

The slice reads and writes whole lines on the memory master. A read uses the
tracker number as ARID, so at most ``NUM_TRACKERS`` reads are outstanding. A
write uses its write-back buffer entry as AWID (0 to ``WB_ENTRIES`` - 1), and
at most 16 writes are outstanding between AW and B in both builds.
Writes are full lines with all strobes set, except an unstashed I/O write to
a line that no cache owned, which enables only the bytes written.

Writes go out on AW in the order in which their data became complete in the
buffer. The one exception is a write whose line already has a write on AXI.
It waits for that write's B response, and the writes behind it go past it.
Two write-backs of one line therefore reach AXI in the order in which they
passed the hazard unit, one at a time.

A read of a line never goes on AR while a write-back of that line that passed
the hazard unit before the read's request is still without its B response.
This includes a flush that passes the hazard unit in the same cycle as a
request for its line, because the flush counts as the earlier of the two. A
write-back that passes after the request may wait on AW until the read has
gone on AR, so a read and a later write of one line can be open on AXI
together. The slice then does not use the read's data, so the memory need not
order accesses to one address. Read data of different IDs may be interleaved, and the slice accepts one beat per cycle. It holds
``m_axi_rready_o`` low only in reset and while a read error waits for the
error log, never for lack of space. It may hold ``m_axi_bready_o`` low for
some cycles.


When operations meet
--------------------

The slice orders operations on a line at its hazard unit. Requests go through
one lane and evictions (drops and flushes) through another, and each lane
passes one operation per cycle. An eviction of an idle line updates the snoop
filter in place. An eviction of a busy line is absorbed by the line's active
tracker or back-invalidation slot. Either way the drop-ack goes out at once.
An agent owes a tracker an answer from the decision that makes it a snoop
target until its answer arrives, whether or not the snoop has left the slice.
The table gives the outcome wherever two operations can meet, or says that the
order is free.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two requests for one line, I/O bridge transactions included
     - Served in the order they pass the hazard unit, which is their order of
       arrival on the request link whether or not they were parked. Later ones
       wait in the line's wait list, first in first out, and are served after
       the line is released.
   * - Request arriving while others are parked, with a tracker free
     - It joins the park's tail, and the park's head takes the tracker.
   * - Request sent after the drop-ack of the same agent's eviction
     - The request sees the eviction applied, because the eviction passed the
       hazard unit first.
   * - Completion of one transaction and a snoop of the next, to the same
       agent and line
     - They cannot cross. The next transaction on the line starts only after
       the done-ack and all answers of the previous one are in.
   * - Two flushes of one line from successive owners
     - Written to memory in the order they passed the hazard unit, so memory
       ends with the later data.
   * - Requests from two agents, or from an agent and the I/O bridge, in the
       same cycle or for different lines
     - The order is free. The fabric decides the order on the request link,
       and woken requests go ahead of new ones in the request lane.
   * - The park's head and an I/O bridge access, both waiting
     - They take free trackers in turn, so at most one parked request goes
       ahead of a waiting bridge access.
   * - Drop or flush of a line while a request for it is parked
     - The parked request has not reached the hazard unit, so the eviction is
       handled as if the request had not arrived (as for an idle line, or
       absorbed by the line's active tracker). The request's lookup sees the
       eviction applied.
   * - Request and eviction for one line passing in the same cycle
     - The eviction goes first, so the request's lookup sees the copy gone.
   * - Request and eviction for one line in different cycles
     - The one that passes the hazard unit first goes first. An eviction that
       passes later is absorbed by the request's tracker as in the rows below.
       At the ports, a request that arrives after a drop's flit comes after
       the drop, because both wait in the request link's order. A request
       that arrives in the cycle of a flush's last beat or later comes after
       the flush, unless the flush still waits in the slice behind earlier
       data-link packets (two cycles each), for a free write-back buffer
       entry or for room for its drop-ack. Closer arrivals, and a request
       that arrives before the eviction, may pass in either order.
   * - Eviction absorbed between the request's hazard insert and its decision
     - Recorded and applied to the lookup result before the decision.
   * - Eviction absorbed after the decision, from an agent that does not owe
       the tracker an answer (the requester's own before its done-ack
       included)
     - Edits the live state. The sharer is removed, the count is lowered or
       the owner is cleared.
   * - Eviction absorbed from an agent that owes the tracker an answer
     - The agent ends unlisted, and in count mode the eviction counts as one
       holder answer. The data source waits for the agent's own answer. A
       snoop-ack with I means the slice supplies the data, from the absorbed
       flush if there was one and otherwise from memory. A forward-done means
       the agent had already forwarded, and the slice sends no data. A flush's
       data always goes to memory.
   * - Flush absorbed after a speculative read was issued
     - The flush data is the source and the read's data is dropped. The
       tracker is not freed before the read returns.
   * - Flush of an idle line before a request for it (passed first as in the
       row on requests and evictions in different cycles)
     - The request issues no speculative read, and its memory read waits for
       the flush's write response, so it returns the flushed data.
   * - Upgrade that loses to another writer
     - The upgrader is killed while its upgrade waits (agent rule 6). When the
       upgrade is served the agent is no longer listed, so it gets a fill in M.
   * - Snoop crossing an eviction
     - The agent holds its answer until the drop-ack and then answers I (agent
       rule 5). The tracker cannot end before that answer.
   * - Snoop reaching an agent with its own request pending, parked
       included
     - Answered from the current stable state (agent rule 6).
   * - Speculative read returning after forwarded or flushed data
     - Its data is dropped. The tracker records which source counts.
   * - Retry and resend grant arriving in either order
     - The agent keeps both and resends once it holds one of each (agent
       rule 8). A grant is not lost and a resent request is never refused.
   * - Owed grant and a new request when a park entry frees
     - The entry is kept for the grant. The new request is parked only if
       another entry is free, and is refused otherwise.
   * - Resent request while no request is parked and a tracker is free
     - It takes the tracker, and its kept entry goes to the next owed grant.
   * - Snoop link out of credits
     - Snoops wait in the slice in the order their jobs were accepted, and
       the trackers that sent them wait for answers. Requests are still
       accepted, parked or retried, evictions are acknowledged and completions
       continue on the other links. Nothing is dropped.
   * - Request for a line chosen as a victim
     - See `Back-invalidation`_. The request waits until the victim's slot
       ends and then misses, so an upgrade becomes a fetch-owned.
   * - Stashed write and any request, eviction or I/O access on its line
     - See `Stashing`_. The line is busy from the stashed write's lookup to
       the end of its stash, so requests wait in the line's wait list and
       evictions are absorbed as for an I/O write.

Back-invalidation
~~~~~~~~~~~~~~~~~

The snoop filter has no room for a line that misses in a full set, so the
slice frees a way by taking every copy of another line back. The victim is an
invalid way if there is one, otherwise a way with no owner, otherwise a
rotating choice, and never a way that a tracker, slot or done-ack entry holds.
One of four back-invalidation slots (home ids ``NUM_TRACKERS`` to
``NUM_TRACKERS`` + 3) takes the victim together with the requester's way.
Without a free slot the request gives the way back and looks up again after
the next snoop filter write in its bank or the next slot to end.

The slot first claims the victim's line at the hazard unit, like a request. If
that line is busy, the request gives the way and the slot back and waits in the
same way. Otherwise the victim line is now busy, and a request for it that
arrives later waits behind the slot and then misses, so an upgrade of the
victim line becomes a fetch-owned with data. A claim may wait while the request
lane searches. After ``CLAIM_PRIORITY_CYCLES`` (8) refused cycles it takes
priority over the request lane for one cycle, so a claim is decided at most
``CLAIM_PRIORITY_CYCLES`` + 2 (10) cycles after the slot raises it, whatever the
load on the request lane.

The slot then reserves a write-back buffer entry for the victim line and reads
the victim's live entry behind every earlier operation on its set, so an
eviction that passed the hazard unit before the claim is applied first. The
same operation writes the way invalid, so the victim never hits again. The
requester does not wait for the recall. It is served as a miss, but its
completion write to the way waits until the invalidating write is done.

From the entry it read, the slot recalls the owner and kills the sharers
(pointer or presence form), sends kill-all to every agent but the owner in
count mode, or sends recover to every agent for a shared-by-all entry. Every
target answers once. Owner data answered in M or O goes to memory through the
reserved entry. Otherwise the entry is given back unused in the cycle in which
the slot releases the victim line, with no write on AXI, so a later read of the
victim line does not wait for it. Evictions of the
victim line that arrive while the slot is active are absorbed by the slot under
the rules of `When operations meet`_, and a flush's data goes to memory through
its own write-back entry. The slot ends when every answer is in and its data is
in the write-back buffer. It then releases the victim line, and its end wakes
every lookup that waits for a slot or a way.

For example, agent 2 holds line V in M in the only way left in a full set. A
fetch-shared for line X in that set takes a slot, which claims V, reads and
invalidates the way, and sends recall to agent 2. Agent 2 answers with
snoop-data M, the data goes to memory, and the slot ends. Meanwhile X was
served from memory, and its entry is written to the way once the invalidating
write was done. A fetch-owned for V from agent 5 that arrived during the recall
waits behind the slot, then misses and gets a fill in M with the written-back
data.

A recall or recover target that breaks the agent rules by sending both
snoop-data in M or O and a snoop-ack for one slot has the first of the two
that the slice takes counted as its answer, and the other is dropped and
logged as unexpected (class 3). The slice takes the packet first when its
first beat arrives a cycle or more ahead of the snoop-ack at an idle data link,
and its data then goes to memory through the slot's entry, once. The write is
of the victim line only, and it is ordered like owner data with every other
write-back and read of that line. A target whose eviction the slot absorbed
owes no data, so its packet is always dropped.

Errors
------

Errors never hang the slice. Each is logged as in `Registers`_ with the class
number given in the tables below (``err_class_e`` in the RTL).

Snoop filter errors
~~~~~~~~~~~~~~~~~~~

Each entry holds two SECDED code words, one over the tag and one over the
directory field. A lookup reads all ways of the set, and any nonzero syndrome
replays the lookup with corrected data, which costs cycles only on an error.

Each way of a set is stored as one 78-bit word of two 39-bit columns. The low
column holds the tag code word and the high column the directory code word.
A code word is ``{overall parity, check bits, data}`` with the data in the low
bits, six check bits for both fields, and the overall parity over check and
data bits. Hamming positions are given to the data bits in order, skipping the
powers of two, starting at position 3.

.. list-table:: Snoop filter way word
   :header-rows: 1
   :widths: 24 38 38

   * - Bits
     - Large build
     - Small build
   * - Tag data
     - 27:0 (``SF_TAG_W`` = 28)
     - 28:0 (``SF_TAG_W`` = 29)
   * - Tag check bits, parity
     - 33:28, 34
     - 34:29, 35
   * - Unused, zero
     - 38:35
     - 38:36
   * - Directory data
     - 70:39 (``sf_dir_t``, 32 bits)
     - 60:39 (``sf_dir_t``, 22 bits), 70:61 zero
   * - Directory check bits, parity
     - 76:71, 77
     - 76:71, 77

``sf_dir_t`` is packed with ``kind`` in its top three bits, then
``owner_valid``, ``owner`` and ``sharers`` in the low bits. In pointer form
``sharers`` holds pointer *p* in bits *p* x ``AGENT_W`` upwards and the number
of valid pointers in its top ``PTR_NUM_W`` bits, with the pointers in rising
agent order. In count form its low ``AGENT_CNT_W`` bits hold the sharer count.
In presence form bit *a* is set when agent *a* holds a shared copy. Every field
that the kind does not use is zero, and an invalid way is all zero with good
check bits.

.. list-table:: Snoop filter errors in a way that is not busy
   :header-rows: 1
   :widths: 22 50 14 14

   * - Error
     - Action
     - Class
     - Interrupt
   * - Single bit, tag or directory
     - Corrected and counted. The corrected entry is written back unless a
       write to that way has entered the bank since the read.
     - 0
     - off by default
   * - Double bit in the directory, tag good
     - The entry is rewritten as shared-by-all.
     - 1
     - on by default
   * - Double bit in the tag
     - The way is retired until reset and the retired-way count goes up.
     - 2
     - on by default

An error in a busy way is logged and otherwise ignored. We can afford that
because the tracker rewrites the way whole at its completion.

The next transaction on a shared-by-all line, or the slot that picks it as a
victim, sends recover to all agents, waits for exactly one answer from each,
and rebuilds the entry. After recover no agent holds the line, so the request
is then served as on an invalid entry, with the owner's snoop-data (if any) as
its data. An upgrader's own recover answer takes its copy, so it gets a fill in
M. When the owner returned dirty data (M or O) and the request does not end in
M, the slice writes that data to memory before the line is released. For
example, a fetch-shared that recovers M data from agent 3 gets a fill in E with
that data, and the same data goes to memory.

In a set with a retired way, each miss is resolved by a recover broadcast,
the miss that found the error included, because the lost line could be any
line of the set. Hits are served normally. Drops and flushes from unlisted
agents are expected in such a set and on a shared-by-all line. They are
acknowledged without a log record, and flush data is written to memory.

Protocol and bus errors
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Other errors
   :header-rows: 1
   :widths: 36 50 14

   * - Error
     - Action
     - Class
   * - Drop or flush from an agent that the entry does not list
     - Acknowledged, flush data written to memory
     - 3
   * - Snoop-ack, forward-done or snoop-data that no snoop asked for or that
       its snoop does not take, or done-ack that no completion asked for
     - Dropped
     - 3
   * - Request with ``resend`` set from an agent that holds no unused
       grant, checked as the request is admitted
     - Handled as a new request
     - 3
   * - Request with an unused op code
     - Dropped, its credit returned. A resend also spends its agent's grant
       (see `Parked requests and retries`_).
     - 3
   * - Memory read answered SLVERR or DECERR
     - Data delivered unchanged, one event per read whichever beats carry the
       error
     - 4
   * - Memory write answered SLVERR or DECERR
     - The write counts as done
     - 5
   * - Unsupported I/O access
     - SLVERR with no side effect, see `I/O bridge`_
     - 6

Poisoning of data is later work, so a memory read error reaches the requester
only through the log.


Atomics
-------

An atomic works on 4 or 8 bytes at byte offset ``atomic_word`` times 4 in the
line, using the low 4 or all 8 bytes of ``operand`` and ``compare``. For 8
bytes bit 0 of ``atomic_word`` is ignored, so the operand never crosses a
256-bit beat. The unused operation code 3 writes the old value back. The slice
recalls every copy, the requester's own included (recall to the owner, kill to
the sharers, or kill-all to every agent but the owner in count mode), and takes
the owner's data or memory data. It then applies the operation, writes the
whole line to memory, and sends atomic-old with the line as it was before the
operation. Nothing stays cached, and the requester ends in I.

.. list-table:: Atomic operations
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - New value at the offset
   * - add
     - old + operand, wrapping at the operand size
   * - swap
     - operand
   * - compare-swap
     - operand if old equals compare, else old (the line is written either
       way)


I/O bridge
----------

The bridge is an AXI4 slave for I/O masters. Each access becomes one
transaction at the slice on its line, so an I/O access is coherent with the
caches. An access is supported when all bytes it touches lie in one 64-byte
line, its size is at most 32 bytes, and its burst is INCR (any burst type is
accepted for a single beat). For example, four 8-byte beats from byte 36 of a
line are supported, and the same burst from byte 40 is not. Anything else is
answered with SLVERR and has no side effect. A refused write still takes all
its beats, a refused read returns all its beats with zero data, and each
refused access raises one error event of class 6 with the line of its start
address. Supported accesses get OKAY, also when memory answered with an error.

Narrow beats are supported. A write beat writes the bytes whose strobe is set
and whose lane lies inside the beat, and other strobes are ignored. A read
beat carries the 32-byte half of the line that holds its address, so its
bytes are on their own lanes. The beats of one read are returned together,
never interleaved with those of another read. W beats are accepted only after
their write's AW. The bridge keeps ``IO_TXNS`` (4) accesses, refused ones
included, and one more address on each of AW and AR. An access leaves once its
response (B, or the last R beat) is offered, so at most six accesses are open
without an offered response, and at most five reads or five writes.

An I/O read takes a copy from the owner, or memory data when there is no owner,
and changes no cache state. It returns the line as of the owner's answer, so a
write that an E or M owner makes silently after answering is not in it. An I/O
write kills all copies, merges the written bytes into the line and writes the
line to memory. The owner gets recall when some bytes of the line are not
written, so that its data can be merged, and kill otherwise. The write's response is sent once no copy is left and the
line is in the write-back buffer.

The bridge holds at most one transaction per line, and starts the
transactions of a line in the order it accepted their addresses, an AW before
an AR accepted in the same cycle. A read can start once its address is taken,
and a write once its last beat is taken. A started transaction joins the
line's order like an agent's request (see `When operations meet`_), so it
waits behind at most one transaction of each agent. Writes with the same ID are
issued one after the other, each starting once the previous one's response
condition holds, so a polling agent sees them in order. Responses with the same
ID come back in order, and there is no order between IDs. Across slices the
order is the I/O interconnect's job, which must wait for a response before a
dependent write to another slice. The bridge is never refused and never
granted. It holds its access at the request lane and takes a free tracker on
its turn against the park's head (see `Parked requests and retries`_).
A write may carry a stash hint, which `Stashing`_ describes.


Stashing
--------

An I/O master can push the line it writes into one caching agent's cache, so
that a core that polls for DMA data finds the line there instead of in
memory. We call this a stash. Only I/O writes stash, and caching agents
originate none.

A write asks for a stash with ``s_axi_awuser_i`` (``io_awuser_t``): bit 5 set,
and bits 4:0 naming the target agent. The bridge samples the hint together
with ``CTRL.STASH_EN`` at the AW handshake. With the enable clear the hint is
ignored, and a change of the enable after the handshake does not affect the
write. A target that is not below ``NUM_AGENTS`` (8 or more in the small
build) names no agent. Such a write raises one class 6 event with its line,
runs without its stash and ends with OKAY. A write that is refused with
SLVERR has no stash and raises only its own class 6 event.

A stashed write is an ordinary I/O write, as under `I/O bridge`_, followed by
a stash phase in the same transaction. Three things differ.

#. Way. The lookup takes the line's own way on a hit, or on a miss an invalid
   way that no other transaction holds. It never takes a victim, a
   back-invalidation slot or a wait for a way. With no such way the stash is
   dropped and counted in ``CNT_STASH_DROPPED``, and the write runs as an
   unstashed one.
#. Whole line. A stashed write that does not cover all 64 bytes gets the
   rest of the line as an atomic does: the owner gets recall and its data is
   merged, or with no owner the line comes from memory, by a speculative read
   or a read of its own. An owner's flush absorbed meanwhile supplies the
   data instead, and an owner that answers the recall with no copy leaves the
   line to memory. Memory is then written with every strobe set. A stashed
   write of the whole line sends the owner kill, as an unstashed one does.
#. Stash phase. The slice sends a stash snoop to the target alone, and the
   target answers once, with stash-accept or with snoop-ack I (decline), under
   agent rule 10.

The stash snoop goes out with the jobs of the write's first phase when that
phase sends the target nothing, that is, when the target is neither the
owner nor a listed sharer and the phase is not a kill-all or recover
broadcast. With no other job the stash snoop is then the write's first snoop.
When the first phase does snoop the target, the stash snoop goes only after
the target's own answer to that snoop is in. An eviction of the target
absorbed meanwhile is not enough, because the first-phase snoop may still be
on its way to the target and would remove the stashed copy. The target
therefore never owes a first-phase answer and a stash answer at once, and a
snoop-ack I from it while the stash snoop is unanswered is the decline.

The write's response is not held by the stash phase. BRESP goes out as for an
unstashed write, once no copy is left and the line is in the write-back
buffer. After an accept the slice sends a fill in E to the target with the
written line, once that line is in the write-back buffer and every answer of
the first phase is in. The fill has ``txn`` zero and the done-ack name in
``hid`` like every fill, and the target matches it to its stash by the line
(rule 1 leaves no other transaction on the line). The target answers with
done-ack. The directory entry names the target as owner in E from the fill on,
as for every fill, so an eviction of the target absorbed after the fill is
applied to it. Memory already holds the line, so E is correct. After a decline
the way ends invalid and nothing stays cached, and the line is released once
the line is in the write-back buffer and every first-phase answer is in, since
a decline can arrive before either. Accepts and declines are counted in
``CNT_STASH_ACCEPTED`` and ``CNT_STASH_DECLINED``.

The line stays busy from the lookup to the end of the stash phase, which is
the done-ack after an accept and the decline otherwise. Every later request
for the line, the target's own included, and the bridge's next access to the
line wait in the line's wait list.

For example, agent 3 polls a buffer in line L and holds no copy. A DMA engine
writes all 64 bytes of L with a stash hint for agent 3. No cache holds L, so
the stash snoop is the write's first snoop and leaves in cycle 6. BRESP goes
out once the line is in the write-back buffer. Agent 3 has no transaction on
L and accepts, gets L in E with the written data and sends done-ack. Its next
load of L hits in its cache. The stash snoop leaves in cycle 6 when cycles are
counted as in `Performance targets`_, with cycle 0 the cycle in which the
bridge offers the write to the slice.

.. list-table:: Stashed writes against other operations
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Target with a request for the line in flight, parked, waiting in the
       line's wait list or refused and waiting for its resend grant
     - The target declines. Its request is served after the stash phase, in
       its order on the line.
   * - Target that is a listed sharer or the owner
     - The first phase snoops it (kill, or recall for a partial write from
       the owner). The stash snoop follows the target's answer, so the target
       then holds no copy.
   * - Target's eviction crossing its first-phase snoop
     - The eviction is absorbed and acknowledged. The target holds its answer
       until the drop-ack, and the stash snoop waits for that answer. In count
       mode the eviction counts as one holder answer as usual.
   * - Count-mode line
     - The first phase is a kill-all broadcast, which reaches the target, so
       the stash snoop waits for the target's answer to it.
   * - Line found shared-by-all or in a set with a retired way
     - The first phase is a recover broadcast, and the stash snoop waits for
       the target's answer to it. The stash goes on only if a way was taken.
   * - Eviction of the line during the stash phase
     - Absorbed as for any transaction on the line. After the fill, the
       target's own eviction of its new copy is absorbed or, once the line has
       passed to a done-ack entry, handled as for an idle line.
   * - Fetch, upgrade, atomic or I/O access to the line
     - Waits in the line's wait list until the stash phase ends. An upgrade
       from an agent killed in the first phase is then served as a
       fetch-owned.
   * - Forward or completion of an earlier transaction on the line
     - They cannot meet. The stashed write starts only after the done-ack and
       every answer of the earlier transaction are in.
   * - Done-ack of the stash fill
     - The fill names a done-ack entry when one is free as it starts, and the
       transaction otherwise, as every fill does. The line stays busy until
       the done-ack is in.
   * - Back-invalidation
     - A stash never takes a victim. A slot whose victim is the stashed line
       finds it busy, and its request waits as for any busy victim.
   * - Same-ID I/O writes
     - The next write starts once the previous one's response condition
       holds, whatever its stash phase does. A next write to the same line
       waits in the line's wait list.
   * - Response and stash fill
     - Either order on the links. BRESP may leave long before the accept.
   * - Write-back entry of the stashed line
     - It leaves the read-after-write and write-after-write order at its B
       response as every entry does, but is freed only when the stash has
       ended (decline, drop, or the fill's read of its second beat).
   * - Write-back array read port
     - Shared per packet between AXI W and stash fills, in turn when both
       wait. A stash fill starts only with the port for both beats and two
       data credits, so it never holds the data link idle.
   * - ``CTRL.STASH_EN`` cleared after the write's AW handshake
     - The stash runs to its end.
   * - Snoop link out of credits
     - The stash snoop waits in order with the other snoops.


Registers
---------

Registers are 32 bits wide at word-aligned offsets, and ``apb_paddr_i`` bits
1:0 are ignored. Bits that no field names read zero, and writes to them are
ignored. A write changes only the bytes whose ``apb_pstrb_i`` bit is set, and
writes to read-only fields of a read-write register are ignored.
``apb_pprot_i`` is not checked, so every access is allowed whatever its
protection type. ``apb_pslverr_o`` is raised, with no other effect, for an
access to an unlisted offset, a write to a read-only register and a read of
the write-only ``ERR_LOG_CTRL``. Such a read returns zero. Out of reset
``apb_pready_o`` is high in the access phase, so a transfer takes no wait
states, and the register block works during the snoop filter's init sweep. A
read returns the register as it was in the transfer's setup phase, so an
event in the access phase shows in the next read.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 10 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5348_0100
     - Block code 0x5348 in bits 31:16, major revision in bits 15:8 and
       minor revision in bits 7:0 (0x01 and 0x00 for release 1.0)
   * - 0x004
     - ``CONFIG0``
     - RO
     - see fields
     - Build parameters
   * - 0x008
     - ``CONFIG1``
     - RO
     - see fields
     - Build parameters
   * - 0x010
     - ``CTRL``
     - RW
     - 0x0000_0005
     - Control
   * - 0x014
     - ``STATUS``
     - RO
     - 0x0000_0000
     - Init done and retired ways
   * - 0x018
     - ``INT_ENABLE``
     - RW
     - 0x0000_017E
     - Interrupt enables, one bit per status bit
   * - 0x01C
     - ``INT_STATUS``
     - W1C
     - 0x0000_0000
     - Interrupt causes
   * - 0x020
     - ``ERR_LOG_STATUS``
     - RO
     - 0x0000_0000
     - Log level and overflow count
   * - 0x024
     - ``ERR_LOG_CTRL``
     - WO
     - 0x0000_0000
     - Pop the head record, clear the overflow count
   * - 0x028
     - ``ERR_REC0``
     - RO
     - 0x0000_0000
     - Head record, class, set, way and agent
   * - 0x02C
     - ``ERR_REC1``
     - RO
     - 0x0000_0000
     - Head record, line address bits 31:0
   * - 0x030
     - ``ERR_REC2``
     - RO
     - 0x0000_0000
     - Head record, line address bits 41:32
   * - 0x040
     - ``SF_SINGLE_COUNT``
     - RO
     - 0x0000_0000
     - Corrected single-bit errors, saturating
   * - 0x050
     - ``INJECT_CTRL``
     - RW
     - 0x0000_0000
     - Error injection target
   * - 0x054
     - ``INJECT_TAG_MASK0``
     - RW
     - 0x0000_0000
     - Tag code word bits to flip, 31:0
   * - 0x058
     - ``INJECT_TAG_MASK1``
     - RW
     - 0x0000_0000
     - Tag code word bits to flip, 38:32
   * - 0x05C
     - ``INJECT_DIR_MASK0``
     - RW
     - 0x0000_0000
     - Directory code word bits to flip, 31:0
   * - 0x060
     - ``INJECT_DIR_MASK1``
     - RW
     - 0x0000_0000
     - Directory code word bits to flip, 38:32
   * - 0x080
     - ``CNT_REQUESTS``
     - RO
     - 0x0000_0000
     - Requests given a tracker, supported I/O accesses included
   * - 0x084
     - ``CNT_RETRIES``
     - RO
     - 0x0000_0000
     - Retry flits sent
   * - 0x088
     - ``CNT_SNOOPS``
     - RO
     - 0x0000_0000
     - Snoop flits sent
   * - 0x08C
     - ``CNT_MEM_READS``
     - RO
     - 0x0000_0000
     - Memory reads issued (AR handshakes)
   * - 0x090
     - ``CNT_SPEC_DROPPED``
     - RO
     - 0x0000_0000
     - Speculative reads whose data was not used (the data came from a
       forward, a flush, recalled data or a later read), counted when the
       transaction lets its line go
   * - 0x094
     - ``CNT_MEM_WRITES``
     - RO
     - 0x0000_0000
     - Memory writes issued (AW handshakes)
   * - 0x098
     - ``CNT_EVICTIONS``
     - RO
     - 0x0000_0000
     - Drops and flushes received
   * - 0x09C
     - ``CNT_BACK_INVAL``
     - RO
     - 0x0000_0000
     - Back-invalidation slots started
   * - 0x0A0
     - ``CNT_STASH_ACCEPTED``
     - RO
     - 0x0000_0000
     - Stash snoops answered with stash-accept
   * - 0x0A4
     - ``CNT_STASH_DECLINED``
     - RO
     - 0x0000_0000
     - Stash snoops answered with snoop-ack (declined)
   * - 0x0A8
     - ``CNT_STASH_DROPPED``
     - RO
     - 0x0000_0000
     - Stashed writes whose lookup found no way, so no stash snoop was sent

.. list-table:: Register fields
   :header-rows: 1
   :widths: 20 10 22 10 38

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CONFIG0``
     - 7:0
     - ``AGENTS``
     - 32 / 8
     - ``NUM_AGENTS`` (large / small)
   * - ``CONFIG0``
     - 15:8
     - ``TRACKERS``
     - 64 / 16
     - ``NUM_TRACKERS``
   * - ``CONFIG0``
     - 23:16
     - ``SF_WAYS``
     - 16 / 8
     - Snoop filter ways
   * - ``CONFIG0``
     - 27:24
     - ``SF_BANKS``
     - 4 / 2
     - Snoop filter banks
   * - ``CONFIG0``
     - 31:28
     - ``BUILD``
     - 0 / 1
     - ``BUILD_ID``
   * - ``CONFIG1``
     - 15:0
     - ``SF_SETS``
     - 4096
     - Snoop filter sets
   * - ``CONFIG1``
     - 19:16
     - ``SLICE_BITS``
     - 2 / 1
     - Select bits
   * - ``CONFIG1``
     - 20
     - ``POINTER_MODE``
     - 1 / 0
     - Pointer directory with count mode
   * - ``CONFIG1``
     - 23:21
     - ``BI_SLOTS``
     - 4
     - Back-invalidation slots
   * - ``CONFIG1``
     - 31:24
     - ``WB_ENTRIES``
     - 32 / 16
     - Write-back buffer entries
   * - ``CTRL``
     - 0
     - ``SPEC_READ_EN``
     - 1
     - Speculative reads enabled
   * - ``CTRL``
     - 1
     - ``COUNTER_CLEAR``
     - 0
     - Write 1 to clear ``SF_SINGLE_COUNT`` and all event counters, reads 0
   * - ``CTRL``
     - 2
     - ``STASH_EN``
     - 1
     - Stash hints of I/O writes are taken (see `Stashing`_). A write of
       ``CTRL`` with byte 0 enabled loads it from the data, so a write that
       clears the counters and keeps stashing on is 0x0000_0007.
   * - ``STATUS``
     - 0
     - ``INIT_DONE``
     - 0
     - The init sweep is done (same as ``link_up_o``)
   * - ``STATUS``
     - 31:16
     - ``RETIRED_WAYS``
     - 0
     - Ways retired since reset, saturating at 0xFFFF
   * - ``INT_STATUS``
     - 6:0
     - ``ERR_CLASS``
     - 0
     - Bit *n* is set by each error event of class *n*
   * - ``INT_STATUS``
     - 8
     - ``LOG_OVERFLOW``
     - 0
     - Set when a record is lost because the log is full
   * - ``ERR_LOG_STATUS``
     - 3:0
     - ``LEVEL``
     - 0
     - Records in the log
   * - ``ERR_LOG_STATUS``
     - 31:16
     - ``OVERFLOW``
     - 0
     - Records lost since the last clear, saturating at 0xFFFF
   * - ``ERR_LOG_CTRL``
     - 0
     - ``POP``
     - 0
     - Write 1 to remove the head record
   * - ``ERR_LOG_CTRL``
     - 1
     - ``CLEAR_OVERFLOW``
     - 0
     - Write 1 to clear ``OVERFLOW``
   * - ``ERR_REC0``
     - 3:0
     - ``CLASS``
     - 0
     - Error class 0 to 6 (`Errors`_)
   * - ``ERR_REC0``
     - 15:4
     - ``SET``
     - 0
     - Set index
   * - ``ERR_REC0``
     - 19:16
     - ``WAY``
     - 0
     - Way (snoop filter classes)
   * - ``ERR_REC0``
     - 24:20
     - ``AGENT``
     - 0
     - Agent (protocol errors)
   * - ``ERR_REC0``
     - 31
     - ``VALID``
     - 0
     - The log is not empty and the record fields are meaningful
   * - ``ERR_REC1``
     - 31:0
     - ``LINE_LO``
     - 0
     - Line address bits 31:0
   * - ``ERR_REC2``
     - 9:0
     - ``LINE_HI``
     - 0
     - Line address bits 41:32
   * - ``INJECT_CTRL``
     - 0
     - ``ARM``
     - 0
     - Inject on the next write of the chosen entry, cleared by the slice
       when done
   * - ``INJECT_CTRL``
     - 15:4
     - ``SET``
     - 0
     - Set index of the entry
   * - ``INJECT_CTRL``
     - 19:16
     - ``WAY``
     - 0
     - Way of the entry

``irq_o`` is high while any bit of ``INT_STATUS`` is set whose bit in
``INT_ENABLE`` is set. The reset value of ``INT_ENABLE`` enables all classes
except corrected single-bit errors, and the log overflow.

The error log is a first-in first-out queue of 8 records. Each error event is
offered to it, and one that finds it full is counted in ``OVERFLOW`` instead,
so software that pops the records and reads the count sees all errors.
``SET`` is the set index of the record's line. ``WAY`` reads zero outside the
snoop filter classes and ``AGENT`` outside protocol errors. The line address
reads zero when it is unknown, as after a tag double-bit error, whose record
still gives the set and way. For a protocol error the line is the flit's, or
the home id's line for an unexpected answer, which is zero when the home id
holds no line (a free tracker, slot or done-ack entry, or an unused id). That
line is the one the home id held when the slice took the answer from its
link, even if the home id frees or takes another line before the record
reaches the log.

Events of one cycle enter the log in source order (ingress, snoop filter,
engine, memory master, back-invalidation engine, I/O bridge). The engine
offers one event of each of its causes in a cycle, in the order done-ack
table, answers to trackers, snoop-data to trackers, evictions absorbed by
trackers and decisions, and the back-invalidation engine offers answers to
slots ahead of snoop-data to slots. Events that meet at one tracker or slot,
in one cycle or in cycles that follow, are each offered. The record that
a pop removes is free for the events of later cycles, not for those of the
pop's own cycle. While the log is empty,
``ERR_REC0`` to ``ERR_REC2`` read zero. A clear loses no event of its own
cycle. ``COUNTER_CLEAR`` and ``CLEAR_OVERFLOW`` restart their counts from that
cycle's events, and an ``INT_STATUS`` bit written with 1 in the cycle in
which its class fires stays set.

Error injection flips the bits set in the two masks (bit *i* of a mask flips
bit *i* of the stored SECDED code word) on the next write to the chosen set and
way after ``ARM`` is set. One flipped bit gives a single-bit error on the next
read of that set and two give a double-bit error, unless the entry is written
again before that read. Mask bits above the code word's width are ignored. Any write counts (completion write, eviction
update, correction write or way invalidation), except the init sweep. An
injection armed on a retired way stays armed until reset, because a retired
way is never written.

While ``ARM`` is set, writes to ``INJECT_CTRL`` and the four mask registers
are ignored, so the armed request stays as it was. Software polls ``ARM``
until it reads zero before it arms again. Mask bits above the code word's
width read back as written. ``INJECT_CTRL.WAY`` and ``ERR_REC0.WAY`` have
``WAY_W`` bits, and ``ERR_REC0.AGENT`` has ``AGENT_W`` bits, so the bits above
them read zero (bit 19 of both registers in the small build).

Event counters are 32 bits wide, wrap around, and are cleared only by reset and
``COUNTER_CLEAR``.


Performance targets
-------------------

These are targets under the stated conditions. Measured results are reported
elsewhere and never change them. Cycle 0 is the cycle in which the request flit
is on the request link.

.. list-table:: Targets
   :header-rows: 1
   :widths: 38 22 40

   * - Figure
     - Target
     - Conditions
   * - Request to speculative memory read (ARVALID)
     - cycle 3
     - idle slice, fetch to an idle line, AR channel ready
   * - Request to first snoop flit, or to ARVALID of a read without a
       speculative read
     - cycle 6
     - idle slice, snoop credit available
   * - Stashed I/O write to an uncached line, to its stash snoop flit
     - cycle 6
     - idle slice, snoop credit available, cycle 0 the cycle in which the I/O
       bridge offers the write to the slice
   * - Sustained requests, large build
     - 0.5 per cycle with no retry
     - four requests outstanding per agent, one-way fabric delay 4 cycles on
       each packet, memory read data and write responses after 100 cycles,
       uniform random lines over a footprint far larger than the caches,
       75 % fetch-shared and 25 % fetch-owned, full caches so that each fill
       evicts
   * - All agents hammering one line for 20,000 cycles
     - each request waits behind at most ``NUM_AGENTS`` - 1 earlier ones and is
       retried at most once
     - any delay
   * - Outbound data
     - one flit per cycle
     - credits available
   * - Clock
     - 480 MHz
     - ASAP7 slow corner

An idle slice has no tracker busy, no request parked, empty queues and credits
on all links. The small build's 16 trackers limit it to about 0.14 requests
per cycle under the throughput conditions. That figure is reported and not
targeted. With more requests outstanding than trackers and park entries hold,
requests are refused and resent, and the large build's throughput at eight
requests per agent is likewise reported and not targeted.

Hold-time bounds
~~~~~~~~~~~~~~~~

Every tracker, back-invalidation slot and done-ack entry frees within a bound
that follows from the behaviour of the slice's partners. Each term takes the
largest value the partners have shown since reset, and cycles in which a
partner withholds packets or credits do not count. The testbench checks every
entry against the bound for its own settings.

.. list-table:: Slice terms
   :header-rows: 1
   :widths: 12 88

   * - Term
     - Value
   * - *N*, *T*, *B*
     - agents, trackers and back-invalidation slots of the build
   * - *F*
     - fabric delay: the largest packet delay of any channel plus *N* + 4
       cycles of queueing on the link to the slice, divided by the agents'
       accept probability, plus 16
   * - *M*
     - memory latency: the largest read or write response latency plus 2\ *T*
       cycles of read data ahead of it, divided by the memory's valid or ready
       probability, plus 16
   * - *C*
     - snoop credits given to the slice
   * - *Q*
     - snoop flits that can wait ahead of and including a transaction's own,
       (*T* + *B*) *N*, drained at one flit a cycle, or *C* per *F* + 2 cycles
       when credits are short: *Q* = (*T* + *B*) *N* max(1, (*F* + 2) / *C*)
   * - *H*
     - one transaction's hold on its line: 16 + 2(*T* + *B*) + *Q* + 4\ *F* +
       3\ *M* (lookup behind every queued write, the snoop queue, snoop and
       answer each way plus a held answer's eviction round trip, a memory
       read that waits behind a write-back, and the copy of an atomic's or I/O
       write's line into the write-back buffer, which may wait for a free
       entry)
   * - *n*
     - requests on the line ahead of the tracker's own when it is allocated

.. list-table:: Bounds
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Bound in cycles
   * - Tracker
     - the tracker bound below, with the tracker terms of the slice
   * - Back-invalidation slot
     - *H* + *M*, from the accepted claim to the release (the dirty victim's
       write to memory included)
   * - Done-ack entry
     - 3\ *F* + 16, from the hand-off to the release (forward or completion
       out, done-ack back)

A tracker's bound is built from what its neighbours inside the slice take.
Each tracker term is the longest wait of one kind, counted from the cycle in
which the tracker asks or the event starts, to the cycle of the answer.

.. list-table:: Tracker terms
   :header-rows: 1
   :widths: 8 52 40

   * - Term
     - Wait
     - In the slice
   * - *S*
     - a snoop answer (acknowledgment, forward-done or snoop data), from the
       snoop unit taking the job
     - *Q* + 4\ *F* + 16
   * - *R*
     - memory read data in the tracker's slot, from the read being taken. A
       read waits for every write-back of its line that is pending when it is
       taken, and each of those waits on AXI for the one before it.
     - (*E* + 1) *M*, with *E* write-back buffer entries
   * - *W*
     - the line of an atomic or I/O write copied into the write-back buffer,
       from the copy being taken
     - *M* + 16
   * - *A*
     - the router, the snoop unit, the memory master or the snoop-filter
       write port taking a request, a taken snoop-filter write being done, a
       completion or forward starting on its link, and a fill's last beat
       being read
     - 16 + 2(*T* + *B*) + *Q* + 2\ *F*
   * - *D*
     - the requester's done-ack to the tracker, from the completion or forward
       that names the tracker starting on its link
     - 3\ *F* + 16
   * - *L*
     - the lookup result, from the allocation or from a relook being taken
     - (*n* + 1) *H* + *M*
   * - *V*
     - a wake after a parked lookup, the slot's claim or refusal after a held
       miss, and the victim read after the claim
     - *H* + *M*

A tracker allocated in cycle *t* is free by cycle *t* + *P* (*L* + 2\ *V* +
3\ *A* + 4) + *L* + 2\ *V* + *S* + 2\ *R* + *W* + *D* + 9\ *A* + *N* (2\ *A* + 2)
+ 14, where *P* is the number of its lookups that end in a park or a refusal
and *N* is the number of agents. The first term covers each lookup that ends
in a park or refusal, up to the next relook. The rest covers the last lookup
and its run: the victim claim and read, two snoop jobs and their answers, a
memory read that waits for one already in flight, the completion with its
done-ack, the memory and snoop-filter writes, the release, and one rewrite or
repeated release for each agent's absorbed eviction. A stashed write adds
*S* + *D* + 3\ *A* for its stash snoop and answer, the start and last beat of
its fill, and the target's done-ack. The bound holds when
every snoop answer that the plan waits for comes once and every eviction
absorbed while the tracker holds its line comes from a different agent. A
fill from memory starts on its link behind its read data, so
cycles with a read of the tracker in flight do not count toward *A* for the
start of a completion or its last beat.

For example, the small build with the default fabric (delay 1, accept always,
16 credits) and memory (10 to 40 cycles) gives *F* = 29, *M* = 88, *Q* = 310
and *H* = 746. The tracker terms are then *S* = 442, *R* = 1,496,
*W* = 104, *A* = 424, *D* = 103 and *L* = *V* = 834 with no request ahead, so
a tracker that is never parked must free within 16,773 cycles, a slot within
834 and a done-ack entry within 103.
