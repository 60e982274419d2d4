Integration guide
=================

This guide is for the SoC integrator: ports, clocks and resets, crossings, the AXI behaviour an
interconnect sees, interrupts, the key port, parameters and configurations, and timing
constraints. The top level is ``hce_top`` (``rtl/top/hce_top.sv``); its file list is
``rtl/top/top.f`` (paths relative to the repository root, dependency order).

Ports
-----

Clocks and resets
  ``aclk_i`` bus clock (500 MHz in the reference flow), ``arst_ni`` its active-low
  asynchronous reset; ``eclk_i`` engine clock (400 MHz), ``erst_ni`` its active-low asynchronous
  reset. Each reset is synchronized inside the block (asynchronous assertion, synchronous
  deassertion); they may be asserted and released in any order, but a job in flight is lost
  when either is asserted, so reset both together except in a test of recovery.

AXI4 manager (``m_axi_*``)
  All five channels with their full signal sets: AW (``awid`` 6 bits, ``awaddr`` 64, ``awlen``
  8, ``awsize`` 3, ``awburst`` 2, ``awlock``, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4,
  ``awregion`` 4, ``awvalid``, ``awready``), W (``wdata`` DW, ``wstrb`` DW/8, ``wlast``,
  ``wvalid``, ``wready``), B (``bid``, ``bresp``, ``bvalid``, ``bready``), AR (as AW), R
  (``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``). DW is 128 in
  Datacenter-RoT and 64 in Secure-boot. Output ports end in ``_o``, inputs in ``_i``.

AXI4-Lite subordinate (``s_axil_*``)
  32-bit data, 12-bit address, ``awprot``/``arprot`` accepted and ignored, ``wstrb`` honoured
  per byte, one write and one read outstanding. Responses are always OKAY; unmapped addresses
  read as zero.

Key port (``key_*``)
  ``key_valid_i``, ``key_ready_o``, ``key_slot_i`` (4 bits), ``key_data_i`` (512 bits, key byte
  0 in bits 7:0), ``key_len_i`` (7 bits, bytes, 0 to 64), ``key_policy_i`` (32 bits, one bit per
  ``mode_e`` value allowed, bit 24 HMAC). A key is loaded when valid and ready are both high;
  the slot's previous key is zeroized first. The key store is in the aclk domain at the port and
  crosses to eclk inside the block. Keys can never be read back. The key store is not built
  in this release: ``key_ready_o`` is held low and every MAC job ends with ``ST_KEY_EMPTY``
  (see the README's known issues).

Interrupts
  ``irq_cq_o[NumQueues-1:0]`` one per completion queue, ``irq_err_o`` the error interrupt; level,
  active high, registered in the aclk domain.

Clock-domain crossings
----------------------

Every crossing is listed in :doc:`architecture`, "Clock domains and resets". All go through
``hce_fifo_async`` (Gray-code pointers, two-flop synchronizers), ``hce_sync_2ff``,
``hce_pulse_sync`` or ``hce_rst_sync``. For a CDC tool: the synchronizer flops are the two
``q`` stages inside ``hce_sync_2ff``; the asynchronous FIFO's storage is written in the write
domain and read in the read domain under the pointer handshake (a multi-cycle path by design,
constrain with ``set_max_delay -datapath_only`` of one destination period).

AXI behaviour seen by the interconnect
--------------------------------------

* INCR bursts only; ``AxSIZE`` is always the full data width; bursts of 1 to 16 beats; no burst
  crosses a 4 KiB boundary. Unaligned starts and ends use ``WSTRB`` on writes and discard bytes
  on reads (a read may fetch up to DW/8 - 1 bytes before and after the buffer).
* ARID is the read-buffer slot of the burst, 0 to 15 in Datacenter-RoT and 0 to 3 in
  Secure-boot, never reused while a burst of that ID is in flight; at most 16 read bursts are
  outstanding in Datacenter-RoT and 2 in Secure-boot; read data of different IDs may return in
  any order and interleaved.
* AWID is 0x20 plus the write slot, 0x20 to 0x27; at most 8 write bursts outstanding (2 in
  Secure-boot); write data follows its AW in order, a burst's first W beat never leads its AW
  handshake, and a burst is issued only when all of its data is buffered.
* A response from before a reset of the block that arrives after it can be taken for a burst
  issued after the reset under the same ID: reset the interconnect together with the block,
  or drain it first.
* ``AxCACHE`` = 0010 (normal non-cacheable, non-bufferable), ``AxPROT`` = 010, ``AxQOS`` = 0,
  ``AxLOCK`` = 0, ``AxREGION`` = 0.
* SLVERR and DECERR are reported per job in the completion status; the block never hangs on an
  error response.

Configuration parameters
------------------------

``hce_top #(.Config(hce_pkg::CONFIG_DATACENTER_ROT))`` or ``CONFIG_SECURE_BOOT``. The parameter
sets are in ``hce_pkg`` (see :doc:`architecture`, "Configurations"). A custom set is a new
``cfg_t`` constant; every unit checks its parameters at elaboration and stops with a message
that names the parameter and its allowed range.

Timing constraints (SDC guidance)
---------------------------------

* ``create_clock -name aclk -period 2.0 [get_ports aclk_i]`` and
  ``create_clock -name eclk -period 2.5 [get_ports eclk_i]`` in the reference flow.
* ``set_clock_groups -asynchronous -group aclk -group eclk``; in addition bound the FIFO
  pointer and data crossings with ``set_max_delay -datapath_only`` of the destination period.
* Input and output delays on every port of each domain relative to its clock (the reference flow
  uses 20% of the period); the resets as false paths at the input only (they are synchronized
  inside).
* The interrupts are registered outputs; the key port is a valid/ready interface in aclk.
