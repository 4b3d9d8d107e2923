Fulmar-DCLS interface specification
===================================

Fulmar-DCLS runs a pair of 64-bit core halves two cycles apart. The main half drives the
system, and the checker half receives every input of the main two cycles later and drives
nothing but the comparator. Everything the main half does before the comparator has cleared
it is either undoable or held. TCM stores are undone through the undo log, peripheral AXI4
writes wait in the commit buffer, and CAN TX is gated bit by bit at the transceiver pin. A
divergence shows on the error pin exactly three cycles after the checker drives it. In
rollback mode the pair is then taken back to the last committed checkpoint and restarted
within 1,300 cycles. In voting mode a third half runs beside the checker, and a fault of the
checker or the third half is outvoted and repaired at a checkpoint without a rollback.

This document specifies what is seen at the ports of ``flm_top`` and in the registers. It is
written so that the reference model and the top-level tests can be built from it alone.
Where it and the RTL disagree, this document decides which one is fixed.

We use these terms throughout:

- A *cycle* is one period of ``clk_i`` (80 MHz). "Cycle t+1" is the cycle after cycle t.
- A value "in cycle t" is the value sampled at the rising edge that ends cycle t.
- *D* is the cycle in which the checker half drives a value that differs from the value the
  main half drove in cycle D-2. In voting it is also the cycle in which the third half drives
  a value that differs from the main's of D-2 or the checker's of D. All fault timing is
  counted from D.
- A request is *accepted* in the cycle in which its valid and ready are both 1.
- An *interval* is the run of the main half between two snapshot acknowledges. It is
  *committed* when the checkpoint that closes it commits.
- The *block* is ``flm_top`` with everything inside it. The halves, the TCMs, the CAN
  controller copies, the transceivers and the peripherals are outside.

Clocks and resets
-----------------

There is one clock, ``clk_i``, shared by the halves, the block and the CAN bit timing, so
the block has a single clock domain. ``rst_ni`` is the only reset input. It is asynchronous
and active low, and it is released through a two-flop synchronizer inside the block. The
halves get their own resets, ``main_rst_no``, ``chk_rst_no`` and ``thd_rst_no``, from the
block.

Configuration and types
-----------------------

``flm_top`` has one configuration parameter and four type parameters. All types are
defined in ``flm_pkg``.

.. list-table:: Parameters of flm_top
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``FLM_CFG_DEFAULT``
     - Configuration struct ``flm_cfg_t``, below.
   * - ``axi_req_t``
     - ``flm_pkg::axi_req_t``
     - AXI4 master-driven signals of one port.
   * - ``axi_rsp_t``
     - ``flm_pkg::axi_rsp_t``
     - AXI4 slave-driven signals of one port.
   * - ``apb_req_t``
     - ``flm_pkg::apb_req_t``
     - APB4 requester signals.
   * - ``apb_rsp_t``
     - ``flm_pkg::apb_rsp_t``
     - APB4 completer signals.

.. list-table:: flm_cfg_t fields and default values
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Default
     - Meaning
   * - ``log_depth``
     - 1024
     - Undo log entries.
   * - ``log_high_water``
     - 768
     - Live log entries that force a checkpoint.
   * - ``ckpt_words``
     - 96
     - Architectural words per checkpoint (N).
   * - ``cb_writes``
     - 32
     - Writes held by the commit buffer.
   * - ``cb_beats``
     - 128
     - W beats held by the commit buffer.
   * - ``cb_max_burst``
     - 16
     - Longest write burst the commit buffer accepts, in beats.
   * - ``can_channels``
     - 4
     - CAN channels (``CAN_CH``).
   * - ``stagger``
     - 2
     - Delay of the checker half in cycles (STAGGER).
   * - ``se_windows``
     - 4
     - Side-effecting address windows.
   * - ``irq_width``
     - 4
     - External interrupt lines (``IRQ_W``).
   * - ``rb_quiesce``
     - 8
     - Cycles from the start of a rollback to the assertion of the half resets.

The tests use the default configuration. The fixed widths are ``DATA_W`` = 64,
``STRB_W`` = 8, ``TCM_AW`` = 15 (doubleword address, 256 KiB), ``SEQ_W`` = 16,
``CKPT_SEQ_W`` = 32, ``AXI_ID_W`` = 4, ``AXI_ADDR_W`` = 32, ``APB_ADDR_W`` = 12,
``APB_DATA_W`` = 32 and ``CAN_REG_AW`` = 12.

AXI4 structs
~~~~~~~~~~~~

``axi_req_t`` carries ``aw`` (``axi_ax_t``), ``aw_valid``, ``w`` (``axi_w_t``),
``w_valid``, ``b_ready``, ``ar`` (``axi_ax_t``), ``ar_valid`` and ``r_ready``.
``axi_rsp_t`` carries ``aw_ready``, ``w_ready``, ``b`` (``axi_b_t``), ``b_valid``,
``ar_ready``, ``r`` (``axi_r_t``) and ``r_valid``. The fields have their AXI4 meaning.

.. list-table:: AXI4 channel structs
   :header-rows: 1
   :widths: 16 28 14 42

   * - Struct
     - Field
     - Width
     - AXI4 signal
   * - ``axi_ax_t``
     - ``id``, ``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``,
       ``qos``
     - 4, 32, 8, 3, 2, 1, 4, 3, 4
     - AxID, AxADDR, AxLEN, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT, AxQOS
   * - ``axi_w_t``
     - ``data``, ``strb``, ``last``
     - 64, 8, 1
     - WDATA, WSTRB, WLAST
   * - ``axi_b_t``
     - ``id``, ``resp``
     - 4, 2
     - BID, BRESP
   * - ``axi_r_t``
     - ``id``, ``data``, ``resp``, ``last``
     - 4, 64, 2, 1
     - RID, RDATA, RRESP, RLAST

Core port structs
~~~~~~~~~~~~~~~~~

Fields are named from the core's point of view.

.. list-table:: Core port structs
   :header-rows: 1
   :widths: 16 18 10 56

   * - Struct
     - Field
     - Width
     - Meaning
   * - ``tcm_req_t``
     - ``valid``
     - 1
     - Request valid.
   * -
     - ``write``
     - 1
     - 1 for a store, 0 for a load.
   * -
     - ``addr``
     - 15
     - Doubleword address in the TCM.
   * -
     - ``wdata``
     - 64
     - Store data.
   * -
     - ``strb``
     - 8
     - Store byte enables (bit i for bits 8i+7:8i).
   * - ``tcm_rsp_t``
     - ``ready``
     - 1
     - The block accepts a request in this cycle.
   * -
     - ``rvalid``
     - 1
     - Load data valid.
   * -
     - ``rdata``
     - 64
     - Load data.
   * - ``retire_t``
     - ``valid``
     - 1
     - One instruction retires in this cycle.
   * -
     - ``pc``, ``rd``, ``rd_we``, ``rd_wdata``
     - 64, 5, 1, 64
     - Its PC, destination register, write enable and write data.
   * - ``core_stat_t``
     - ``halt_ack``
     - 1
     - The core is halted (level).
   * -
     - ``snap_ack``
     - 1
     - One-cycle pulse at the snapshot boundary.
   * -
     - ``ckpt_valid``, ``ckpt_last``, ``ckpt_data``
     - 1, 1, 64
     - Checkpoint stream toward the block.
   * -
     - ``restore_ready``
     - 1
     - The core takes a restore word in this cycle.
   * - ``core_ctrl_t``
     - ``halt``
     - 1
     - Halt request (level).
   * -
     - ``snap_req``
     - 1
     - Snapshot request (level).
   * -
     - ``ckpt_ready``
     - 1
     - The block takes a checkpoint word in this cycle.
   * -
     - ``restore_valid``, ``restore_last``, ``restore_data``
     - 1, 1, 64
     - Restore stream toward the core.

TCM macro, CAN and APB structs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Other port structs
   :header-rows: 1
   :widths: 16 22 10 52

   * - Struct
     - Field
     - Width
     - Meaning
   * - ``tcm_mem_req_t``
     - ``re``, ``raddr``
     - 1, 15
     - Read enable and doubleword address.
   * -
     - ``we``, ``waddr``, ``wdata``, ``wstrb``
     - 1, 15, 64, 8
     - Write enable, address, data and byte enables.
   * - ``tcm_mem_rsp_t``
     - ``rdata``
     - 64
     - Read data, valid in the cycle after ``re``.
   * - ``can_ctl_t``
     - ``reset``
     - 4
     - Per channel, full reset of a controller copy, configuration cleared.
   * -
     - ``restart``
     - 4
     - Per channel, one-cycle pulse that restarts the protocol state and keeps the
       configuration.
   * - ``can_reg_req_t``
     - ``valid``, ``write``
     - 1, 1
     - One register access in this cycle, and whether it is a write.
   * -
     - ``addr``, ``wdata``, ``strb``
     - 12, 64, 8
     - Byte address bits 11:0, write data and byte enables.
   * - ``can_reg_rsp_t``
     - ``rdata``
     - 64
     - Read data, valid in the cycle after a read.
   * - ``apb_req_t``
     - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 requester signals.
   * - ``apb_rsp_t``
     - ``pready``, ``prdata``, ``pslverr``
     - 1, 32, 1
     - APB4 completer signals.

Ports
-----

Every output has the value in the reset column from the assertion of ``rst_ni`` until the
block leaves reset (see `Reset`_). A struct port whose reset value is 0 has every valid,
ready, enable, ``halt`` and ``snap_req`` at 0. Its other fields are undefined while the
signal that qualifies them is 0.

.. list-table:: Clock, reset and main half
   :header-rows: 1
   :widths: 22 6 16 12 44

   * - Port
     - Dir
     - Type
     - Reset
     - Description
   * - ``clk_i``
     - in
     - 1
     - 
     - Clock, 80 MHz.
   * - ``rst_ni``
     - in
     - 1
     - 
     - Asynchronous active-low reset.
   * - ``main_rst_no``
     - out
     - 1
     - 0
     - Reset of the main half, active low.
   * - ``main_axi_req_i``
     - in
     - ``axi_req_t``
     - 
     - AXI4 master port of the main half.
   * - ``main_axi_rsp_o``
     - out
     - ``axi_rsp_t``
     - 0
     - Responses and readies to the main half.
   * - ``main_tcm_req_i``
     - in
     - ``tcm_req_t``
     - 
     - TCM requests of the main half.
   * - ``main_tcm_rsp_o``
     - out
     - ``tcm_rsp_t``
     - 0
     - TCM ready and load data to the main half.
   * - ``main_retire_i``
     - in
     - ``retire_t``
     - 
     - Retire trace of the main half, compared only.
   * - ``main_stat_i``
     - in
     - ``core_stat_t``
     - 
     - Halt and snapshot acknowledges, checkpoint stream, restore ready.
   * - ``main_ctrl_o``
     - out
     - ``core_ctrl_t``
     - 0
     - Halt and snapshot requests, checkpoint ready, restore stream.
   * - ``main_irq_o``
     - out
     - ``IRQ_W``
     - 0
     - Interrupt lines of the main half, level.

.. list-table:: Checker half
   :header-rows: 1
   :widths: 22 6 16 12 44

   * - Port
     - Dir
     - Type
     - Reset
     - Description
   * - ``chk_rst_no``
     - out
     - 1
     - 0
     - Reset of the checker half, active low.
   * - ``chk_axi_req_i``
     - in
     - ``axi_req_t``
     - 
     - AXI4 master port of the checker half. Compared in lockstep, passed to
       ``chk_axi_req_o`` in split mode.
   * - ``chk_axi_rsp_o``
     - out
     - ``axi_rsp_t``
     - 0
     - ``main_axi_rsp_o`` delayed by STAGGER in lockstep, ``chk_axi_rsp_i`` in split mode.
   * - ``chk_tcm_req_i``
     - in
     - ``tcm_req_t``
     - 
     - TCM requests of the checker half.
   * - ``chk_tcm_rsp_o``
     - out
     - ``tcm_rsp_t``
     - 0
     - ``main_tcm_rsp_o`` delayed by STAGGER in lockstep, own TCM responses in split mode.
   * - ``chk_retire_i``
     - in
     - ``retire_t``
     - 
     - Retire trace of the checker half.
   * - ``chk_stat_i``
     - in
     - ``core_stat_t``
     - 
     - Status of the checker half, compared only.
   * - ``chk_ctrl_o``
     - out
     - ``core_ctrl_t``
     - 0
     - ``main_ctrl_o`` delayed by STAGGER, in every mode.
   * - ``chk_irq_o``
     - out
     - ``IRQ_W``
     - 0
     - ``main_irq_o`` delayed by STAGGER, in every mode.

.. list-table:: Third half
   :header-rows: 1
   :widths: 22 6 16 12 44

   * - Port
     - Dir
     - Type
     - Reset
     - Description
   * - ``thd_rst_no``
     - out
     - 1
     - 0
     - Reset of the third half, active low. Low in every mode but voting (see `Third half
       resets`_).
   * - ``thd_axi_req_i``
     - in
     - ``axi_req_t``
     - 
     - AXI4 master port of the third half, compared only.
   * - ``thd_tcm_req_i``
     - in
     - ``tcm_req_t``
     - 
     - TCM requests of the third half, compared only.
   * - ``thd_retire_i``
     - in
     - ``retire_t``
     - 
     - Retire trace of the third half.
   * - ``thd_stat_i``
     - in
     - ``core_stat_t``
     - 
     - Status of the third half with its checkpoint stream, compared only.
   * - ``thd_can_tx_i``
     - in
     - ``CAN_CH``
     - 
     - TX of the third half's controller copies.

The third half has no output port of its own apart from its reset. At the system level it
takes the checker's outputs (``chk_axi_rsp_o``, ``chk_tcm_rsp_o``, ``chk_ctrl_o``,
``chk_irq_o``, ``chk_can_rx_o``, ``chk_can_ctl_o`` and ``chk_can_reg_o``), so it sees exactly
what the checker sees, two cycles behind the main. It has no split-mode ports. Its inputs are
ignored outside voting, and those of an outvoted third half are ignored until it rejoins
(see `Voting`_), apart from ``thd_can_tx_i``, because the CAN copies are never outvoted.

.. list-table:: CAN controller copies and transceivers
   :header-rows: 1
   :widths: 22 6 16 12 44

   * - Port
     - Dir
     - Type
     - Reset
     - Description
   * - ``main_can_tx_i``
     - in
     - ``CAN_CH``
     - 
     - TX of the main half's controller copies (1 recessive).
   * - ``main_can_rx_o``
     - out
     - ``CAN_CH``
     - all 1
     - ``can_rxd_i`` after the two-flop synchronizer.
   * - ``main_can_ctl_o``
     - out
     - ``can_ctl_t``
     - reset all 1, restart 0
     - Reset and restart of the main copies.
   * - ``main_can_reg_o``
     - out
     - ``can_reg_req_t``
     - 0
     - Register accesses to the main copies.
   * - ``main_can_reg_i``
     - in
     - ``can_reg_rsp_t``
     - 
     - Read data of the main copies.
   * - ``chk_can_tx_i``
     - in
     - ``CAN_CH``
     - 
     - TX of the checker half's controller copies.
   * - ``chk_can_rx_o``
     - out
     - ``CAN_CH``
     - all 1
     - ``main_can_rx_o`` delayed by STAGGER.
   * - ``chk_can_ctl_o``
     - out
     - ``can_ctl_t``
     - reset all 1, restart 0
     - ``main_can_ctl_o`` delayed by STAGGER.
   * - ``chk_can_reg_o``
     - out
     - ``can_reg_req_t``
     - 0
     - ``main_can_reg_o`` delayed by STAGGER. The checker copies do not answer.
   * - ``can_txd_o``
     - out
     - ``CAN_CH``
     - all 1
     - Transceiver TXD, from the guardians.
   * - ``can_rxd_i``
     - in
     - ``CAN_CH``
     - 
     - Transceiver RXD, asynchronous.

A controller copy must keep its TX recessive (1) while it is held in reset, from the cycle
in which its ``reset`` is 1 up to its release, and after the release until it has ended its
bus integration. The CAN slice compares the copies' TX from R0, the first cycle out of reset
(see `Compared slices`_), while the checker's copies are still in reset, and the
guardian gates TXD with the checker copy's TX, so a copy that drove dominant in reset would
show as a disagreement. This covers every reset of a copy:

- the block reset, with ``main_can_ctl_o.reset`` and ``chk_can_ctl_o.reset`` at 1 until
  they fall in R0+1 and R0+1+STAGGER (see `Reset of the block`_),
- a ``reset`` pulse of ``can_ctl_t`` at a lockstep entry from split or at an entry into
  voting,
- a ``restart`` pulse, after which the copy stays recessive until it has seen bus idle.

The third half's copies take ``chk_can_rx_o``, ``chk_can_ctl_o`` and ``chk_can_reg_o``, so
they are reset and restarted with the checker's copies and run as exact copies of them in
every mode. They must not be reset by ``thd_rst_no``. A rollback or a resynchronization in
voting resets the third half, and copies cleared there would lose the configuration and
frame state that the main and checker copies keep, so they would disagree on the next frame.
Outside voting ``thd_can_tx_i`` is ignored.

The half resets do not reset the copies. A copy keeps running while its half is in reset, and
its TX is compared as usual.

.. list-table:: System, TCM, APB and safety ports
   :header-rows: 1
   :widths: 22 6 16 12 44

   * - Port
     - Dir
     - Type
     - Reset
     - Description
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - 0
     - System AXI4 master of the main half, behind the commit buffer.
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - 
     - Its responses.
   * - ``chk_axi_req_o``
     - out
     - ``axi_req_t``
     - 0
     - AXI4 master of the checker half, split mode only, 0 otherwise.
   * - ``chk_axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - 
     - Its responses.
   * - ``tcm_mem_req_o``
     - out
     - ``tcm_mem_req_t``
     - 0
     - Main TCM macro port.
   * - ``tcm_mem_rsp_i``
     - in
     - ``tcm_mem_rsp_t``
     - 
     - Main TCM read data.
   * - ``chk_tcm_mem_req_o``
     - out
     - ``tcm_mem_req_t``
     - 0
     - Checker TCM macro port, split mode only, 0 otherwise.
   * - ``chk_tcm_mem_rsp_i``
     - in
     - ``tcm_mem_rsp_t``
     - 
     - Checker TCM read data.
   * - ``irq_i``
     - in
     - ``IRQ_W``
     - 
     - External interrupts, level, asynchronous.
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - 
     - APB4 register port.
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - 0
     - APB4 response, zero wait states out of reset.
   * - ``err_o``
     - out
     - 1
     - 0
     - Error pin.
   * - ``irq_o``
     - out
     - 1
     - 0
     - Interrupt, level, active high.
   * - ``rst_req_o``
     - out
     - 1
     - 0
     - Reset request, level, active high.

Port timing
~~~~~~~~~~~

The synthesis constraints (``syn/flm_top.sdc``) time the block at 80 MHz, a cycle of
12.5 ns. The logic outside the block is taken to be registered on ``clk_i`` and to use
the port budgets below. An integrating system must meet them.

.. list-table:: Port budgets outside the block
   :header-rows: 1
   :widths: 40 60

   * - Ports
     - Budget
   * - Every synchronous input
     - Arrives at most 3.75 ns (30 % of the cycle) after the clock edge, and at the
       earliest 0.10 ns after it.
   * - Every output
     - Needs at most 3.75 ns (30 % of the cycle) to its receiving register, whose hold
       time is taken as 0.05 ns.
   * - ``tcm_mem_rsp_i``, ``chk_tcm_mem_rsp_i``
     - Arrive between 2.6 ns and 8.0 ns after the clock edge (macro clock to output and
       read mux).
   * - ``tcm_mem_req_o``, ``chk_tcm_mem_req_o``
     - Need at most 2.5 ns to the macro (setup and bank decode), and 0.45 ns of hold.
   * - ``chk_can_tx_i``, ``thd_can_tx_i`` to ``can_txd_o``
     - At most 2.5 ns inside the block, on top of the input and output budgets, so
       ``can_txd_o`` must be valid 6.25 ns after the clock edge.
   * - ``rst_ni``, ``can_rxd_i``, ``irq_i``
     - Asynchronous, not timed.

The halves, the CAN controller copies, the TCM and the interconnect hang on the same
balanced clock tree as the block. Every clock edge in these budgets is therefore the edge
as it arrives at the registers of the neighbours, not at the ``clk_i`` pin. The constraints
reference every port delay to the clock pin of a register of the block (the first flop of
the reset synchronizer). Before the clock tree is built this is the ideal edge. After it,
the port delays move with the tree's insertion delay, so an input is not padded for hold
by the whole insertion delay and an output does not lose it from its budget.

Every output is driven by a flop, at most through one 2:1 mux whose select and data come
from flops. A gate of two flops counts as such a mux with a constant input. Buffers and
inverters are not counted. Synthesis may map a 2:1 mux as two cells, so two logic cells
are taken as such a mux while the output depends on at most three signals in all. The table
below lists the only paths from an input to an output, and with them the only outputs that
may carry more logic after their last flop.
The cells column gives the most logic cells on any path into the output. Every other input
of those cells comes from a flop or from a listed input. ``make synth`` checks the
synthesized netlist against this table.

.. list-table:: Paths from an input to an output
   :header-rows: 1
   :widths: 30 30 8 32

   * - Output
     - Input
     - Cells
     - Logic
   * - ``can_txd_o``
     - ``chk_can_tx_i``, ``thd_can_tx_i``
     - 4
     - Guardian TXD gate, which keeps the transmit delay exactly 2 clocks. The mode of the
       same cycle enables the third copy's TX.
   * - ``tcm_mem_req_o.re``, ``tcm_mem_req_o.raddr``
     - ``main_tcm_req_i.valid``, ``main_tcm_req_i.addr``
     - 1
     - Read of the old doubleword, gated by a ready from flops.
   * - ``main_tcm_rsp_o.rdata``
     - ``tcm_mem_rsp_i.rdata``
     - 2
     - Forwarding mux of the TCM tap.
   * - ``chk_tcm_rsp_o.rdata``
     - ``chk_tcm_mem_rsp_i.rdata``
     - 2
     - Split-mode mux.
   * - ``chk_axi_req_o``
     - ``chk_axi_req_i``
     - 1
     - Split-mode gate on the registered mode.
   * - ``chk_axi_rsp_o``
     - ``chk_axi_rsp_i``
     - 1
     - Split-mode mux on the registered mode.
   * - ``chk_tcm_mem_req_o``
     - ``chk_tcm_req_i``
     - 2
     - Split-mode gate on the registered mode, and the read enable of a load.

The read data toward the halves is defined only while its valid is asserted. The TCM read
data reaches ``main_tcm_rsp_o.rdata`` and ``chk_tcm_rsp_o.rdata`` in the cycle it leaves the
macro. The macro takes up to 8.0 ns, so each half must capture its load data within the
output budget of 3.75 ns. This is the timing requirement of the TCM port on the
integrating system.

The inputs of the third half are timed as the checker's. Each is sampled by the comparator
at the end of the cycle in which the third half drives it. Only ``thd_can_tx_i`` is also
read elsewhere, by the guardians.

.. list-table:: Third-half inputs
   :header-rows: 1
   :widths: 24 46 30

   * - Port
     - Read by
     - Cycle
   * - ``thd_axi_req_i``
     - AW, AR, W and READY slices of the main-third and checker-third trees
     - the cycle it is driven
   * - ``thd_tcm_req_i``
     - TCM slice of those trees
     - the cycle it is driven
   * - ``thd_retire_i``
     - RETIRE slice of those trees
     - the cycle it is driven
   * - ``thd_stat_i``
     - CKPT slice of those trees. The block never stores the third half's stream words.
     - the cycle it is driven
   * - ``thd_can_tx_i``
     - CAN slice of those trees, and the guardian's compare and TXD gate in voting
     - the cycle it is driven, and ``can_txd_o`` in the same cycle

The safety, APB, core control and shell outputs below come from flops. Where a port is
gated, the gate is a 2:1 choice whose select is itself a flop. The cycle numbers in the
sections named in the table already include these registers.

.. list-table:: Registered outputs
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Driven by
   * - ``err_o``, ``rst_req_o``
     - The pin register and the fatal latch of fault collection. Nothing lies between the
       stage-2 compare flags and the pin register except the event OR (see `Error pin`_).
   * - ``irq_o``
     - A register loaded from IRQ_STATUS and IRQ_ENABLE of the cycle before (see
       `Reset request and interrupt`_).
   * - ``apb_rsp_o``
     - ``prdata`` and ``pslverr`` registered in the setup phase, ``pready`` from a flop (see
       `Registers`_).
   * - ``main_ctrl_o``
     - ``halt`` from one register loaded with the next halt decision, so it keeps its cycle.
       ``snap_req`` and ``ckpt_ready`` from the checkpoint controller's registers. The
       restore stream from an output register (see `Restore stream`_).
   * - ``main_irq_o``
     - The synchronizer's second flop, forced to 0 by the registered read record mask.
   * - ``main_can_ctl_o``
     - ``reset`` from the mode controller's register, which is 1 in reset. ``restart`` from
       each guardian's register.
   * - ``main_rst_no``, ``chk_rst_no``, ``thd_rst_no``, ``main_can_rx_o``
     - The half reset registers and the RXD synchronizer.
   * - ``chk_ctrl_o``, ``chk_irq_o``, ``chk_can_rx_o``, ``chk_can_ctl_o``, ``chk_can_reg_o``
     - The last stage of the STAGGER delay line.
   * - ``chk_axi_rsp_o``, ``chk_tcm_rsp_o``
     - The last stage of the delay line in lockstep. In split mode the checker's own
       responses, chosen by a registered split flag of the mode controller. ``rvalid`` in
       split mode is a register and ``ready`` a constant 1.
   * - ``chk_axi_req_o``, ``chk_tcm_mem_req_o``
     - The checker's requests, passed through only while the registered split flag is 1.

Reset
-----

Reset of the block
~~~~~~~~~~~~~~~~~~

While ``rst_ni`` is 0 every output has its reset value and no port accepts a transfer. The
block leaves reset at the second rising edge of ``clk_i`` at which ``rst_ni`` is 1. We call
the cycle after that edge R0, the first cycle out of reset. Then:

- ``apb_rsp_o.pready`` is 0 before R0+1 and 1 from R0+1 (see `Registers`_). The response
  of an access is decided in the cycle before it completes, and R0 is the first cycle in
  which the block can decide it. An APB access whose access phase falls in R0 or earlier
  therefore gets wait states and completes in R0+1. An access whose setup phase is in R0
  completes with no wait state in R0+1.
- ``main_rst_no`` rises in R0+1 and ``chk_rst_no`` exactly STAGGER cycles later. ``halt``
  is 0 when each half leaves reset, so both halves fetch from their reset vector.
- ``main_can_ctl_o.reset`` falls in R0+1, and ``chk_can_ctl_o.reset`` STAGGER cycles later.
- The main's TCM port accepts requests from R0. Its AXI4 port accepts requests from R0+1,
  the cycle in which ``main_rst_no`` rises (see `Handshakes at the main's port`_).
- The system AXI4 master and the TCM macro ports are idle until the main half issues
  requests. ``axi_req_o.b_ready`` and ``axi_req_o.r_ready`` are 1 from R0 (see `Reads`_).
- The mode is fail-silent lockstep.
- The slot check starts in R0 and ends within 240 cycles (see `Slot check`_). No
  checkpoint starts before it has ended.

RAM contents (TCM macros, undo log, slots, commit buffer beats) are not changed by
``rst_ni``. The testbench must not assume that any RAM is cleared. The commit buffer reads
only beats written after the block left reset, so beat content from before a reset is
never checked.

Half resets
~~~~~~~~~~~

The half resets are asserted together (in the same cycle) and released main first, with
``chk_rst_no`` rising exactly STAGGER cycles after ``main_rst_no``. They are asserted
asynchronously with ``rst_ni``, by a rollback, by a lockstep entry from split mode, by an
entry into voting, by a resynchronization and by a fatal fault, and stay asserted until
``rst_ni`` after a fatal fault. Each assertion lasts at least 2 cycles.

While a half is in reset the block presents to it:

- ``*_axi_rsp_o`` and ``*_tcm_rsp_o`` with every valid and ready at 0,
- ``*_ctrl_o.halt`` at 1 after a rollback or lockstep entry, so that the half leaves reset
  halted and takes a restore stream (it is 0 only after ``rst_ni``),
- ``*_irq_o`` and ``*_can_rx_o`` as usual (the CAN copies are not reset with the halves).

A half in reset must drive every output field to 0. The TX of the CAN controller copies is
not a half output and keeps running through a half reset. From the cycle in which ``halt``
falls, the half's TCM port accepts requests, and the main's AXI4 port accepts them from the
second cycle after (see `Handshakes at the main's port`_). The comparator is never armed while
the two sides of a compared pair differ only because one half is in reset (see
`Rollback`_).

Third half resets
~~~~~~~~~~~~~~~~~

``thd_rst_no`` is low in every mode but voting. In voting it is asserted in the same cycle as
``chk_rst_no`` and released in the same cycle as ``chk_rst_no``, so the third half leaves
reset with the checker, STAGGER cycles after the main. While it is low the third half must
drive every output field to 0, and it is presented the checker's inputs as they are.

.. list-table:: Resets of the third half
   :header-rows: 1
   :widths: 34 66

   * - Event
     - ``thd_rst_no``
   * - ``rst_ni``
     - 0 from its assertion, and still 0 after the block leaves reset, because the block
       leaves reset in fail-silent lockstep.
   * - Entry into voting
     - Rises for the first time with ``chk_rst_no`` at the release of the entry's half
       resets (see `Entry and exit`_).
   * - Rollback in voting
     - 0 from S+8 with the other two half resets, and rises with ``chk_rst_no``. The third
       half is restored with the checker.
   * - Resynchronization
     - 0 with the other two half resets after the commit, and rises with ``chk_rst_no``
       (see `Resynchronization`_).
   * - Fatal fault in voting
     - 0 with the other two until ``rst_ni``.
   * - Exit from voting
     - 0 from the first cycle of the new effective mode, and it stays 0.
   * - Rollback, lockstep entry or fatal fault outside voting
     - Stays 0.

A reset of the block during a resynchronization ends it. The block leaves reset in
fail-silent lockstep with ``thd_rst_no`` low, as after any reset, and nothing of the
resynchronization is resumed. The slot that it was writing is left as `Requests that meet`_
gives for a reset during a checkpoint.

Core port
---------

Both halves have the same port. The block drives the main half's inputs and compares the
checker half's outputs. The rules below are obligations of a core half toward the block
unless they say what the block does.

What the checker sees
~~~~~~~~~~~~~~~~~~~~~

In both lockstep modes every input of the checker half equals the same input of the main
half STAGGER cycles earlier. This holds for the AXI4 responses and readies, the TCM
responses, the core control (halt, snapshot request, checkpoint ready, restore stream), the
interrupts, CAN RX, CAN control and the CAN register requests. The checker's AXI4 and TCM
requests go only to the comparator. In voting the third half takes the checker's inputs, so
it sees them in the same cycles as the checker.

In split mode the checker's AXI4 port is wired straight through, without a register, to
``chk_axi_req_o`` and ``chk_axi_rsp_i``, and its TCM port to ``chk_tcm_mem_req_o`` and
``chk_tcm_mem_rsp_i``. The routing follows the effective mode of the same cycle, taken from
a register of the mode controller. ``chk_tcm_rsp_o.ready`` is 1 in split mode, and
``rvalid`` is 1 in the cycle after a checker load is presented to its macro. Its core
control, interrupts and CAN signals are still the main's, delayed by STAGGER.

The halves must be deterministic: given the same inputs in the same cycles, a checker half
drives the same outputs as the main half, STAGGER cycles later, in every field, whether
the field's valid is set or not. A third half drives the same outputs as the checker in the
same cycles.

Halt and release
~~~~~~~~~~~~~~~~

``halt`` is a level. When a core sees ``halt`` = 1 it completes its current instruction,
issues no request of a younger instruction and raises ``halt_ack`` once every request of an
older instruction has been accepted in full, every W beat included. ``halt_ack`` stays 1
while ``halt`` is 1. The fall of ``halt`` is the *release*: the core continues, or, after a
half reset, starts from the restored state. A core that leaves reset with ``halt`` = 1 does
not fetch and accepts a restore stream. A core that leaves reset with ``halt`` = 0 fetches
from its reset vector. A halted core still completes a checkpoint stream that it has
started.

``halt`` is driven from one register, which is loaded with the halt decision of the next
cycle. The register adds no cycle, so ``halt`` rises and falls in the cycles given under
`Rollback`_, `Fault classes`_ and `Modes`_.

Snapshot boundary
~~~~~~~~~~~~~~~~~

``snap_req`` is raised by the block from a register and stays 1 up to and including the
cycle of the main's ``snap_ack``. It is 0 in the cycle after. At its next instruction boundary the core
pulses ``snap_ack`` for one cycle. At the boundary:

- every request of an older instruction has been accepted in full, every W beat included,
- no request of a younger instruction has been accepted,
- a request of a younger instruction may be presented and waiting unaccepted, with its valid
  at 1 (a write stalled by a full buffer, a held read). It belongs to the next interval.

A request accepted in the ``snap_ack`` cycle belongs to the closing interval. A core never
presents a new request in that cycle. The cycle of the main's ``snap_ack`` is the interval
boundary for the whole block, and the undo log's snapshot mark and the commit buffer's
interval tag both switch in it.

The commit buffer accepts no AW and no AR while ``snap_req`` is 1 (see
`Handshakes at the main's port`_), so a peripheral request waiting at the boundary is
never accepted in the ``snap_ack`` cycle and belongs to the next interval. At a mode-change
checkpoint the main's port then stays closed until the cycle after the release, so such a
request is accepted in the new mode and is never issued twice.

The core copies into its shadow the architectural state that follows every older
instruction, including the results of requests accepted in the ``snap_ack`` cycle. A read
of an older instruction may have been accepted and still be on the bus at the boundary, and
the shadow then follows that read, so a restore of the checkpoint does not present it
again. After ``snap_ack`` the core keeps running, unless ``halt`` is 1, and streams the
shadow.

Checkpoint stream
~~~~~~~~~~~~~~~~~

The stream is a valid/ready stream of N = 96 words from the core (``ckpt_valid``,
``ckpt_data``, ``ckpt_last``) with ``ckpt_ready`` from the block. Words go in order 0 to
N-1, and ``ckpt_last`` is 1 on word N-1 only. The first word may be presented from the
cycle after ``snap_ack``. ``ckpt_ready`` comes from a register and may be 0 in any cycle.
It never depends on ``ckpt_valid`` of the same cycle. A core must hold a
presented word until it is accepted. The block reads the stream from the main only and
compares the checker's stream in the checkpoint slice, and in voting the third half's too.
If the checkpoint is abandoned by a rollback, the half is reset and its stream ends there.

Restore stream
~~~~~~~~~~~~~~

The block drives ``restore_valid``, ``restore_data`` and ``restore_last`` only while the
half is halted after a half reset. Word i is state word i, in the layout of the checkpoint
stream, and ``restore_last`` is 1 on word N-1. The core takes a word when ``restore_valid``
and ``restore_ready`` are both 1. A new stream replaces the earlier one, whether that was
partial or complete. After ``restore_last`` the state is complete, and the core restarts
from the last complete stream at the release. The checker receives the same stream STAGGER
cycles later and its ``restore_ready`` is compared. In voting the third half receives the
checker's stream in the same cycles, and its ``restore_ready`` is compared too.

``restore_valid``, ``restore_data`` and ``restore_last`` come from an output register. A
word is loaded into it when the register is empty or its word is taken in the same cycle,
so a core that holds ``restore_ready`` at 1 takes one word per cycle. A word leaves the slot
store one cycle before it is presented. The register is emptied when the rollback stops on
a fatal fault, so ``restore_valid`` can fall without a handshake only then.

TCM port
~~~~~~~~

The main's TCM port takes one load or store per cycle and never stalls for a request that
follows a store, whatever its address and strobes.

- ``ready`` is a flop. It depends on block state only, never on ``valid`` in the same
  cycle.
- A load accepted in cycle t returns ``rvalid`` = 1 with ``rdata`` in cycle t+1.
  ``rvalid`` is a flop and is 0 in every other cycle. ``rdata`` is defined only while
  ``rvalid`` is 1.
- A store writes ``wdata`` under ``strb`` to doubleword ``addr``. A store has no response.
- A load accepted in cycle t+1 or later sees every store accepted before it, including a
  store accepted in cycle t. A load accepted in t, followed by a store to the same
  doubleword in t+1, returns the data from before the store.
- One request is accepted per cycle at most.

``ready`` is 1 out of reset except in these cases:

- The log holds 1,024 live entries at the start of the cycle (see `Undo log`_), counting
  a store accepted in the cycle before. This stops loads and stores alike.
- A rollback is in progress. ``ready`` is 0 from S+1 (see `Rollback`_) and rises in the
  cycle in which the main's ``halt`` falls at the release, so the main's first request
  after a release is accepted at once when the log has room.
- A lockstep entry from split mode or an entry into voting is in progress. ``ready`` is 0
  from the cycle before the half resets are asserted, and it rises in the cycle before the
  main's ``halt`` falls, while the main is still halted.
- A fatal fault has been seen, from the cycle after fault collection sees it until reset.

``ready`` is set from the same next-cycle rollback and fatal terms as the ``halt``
register, so it cannot fall in the cycle S of a rollback start itself. A handshake in S is
discarded, as on the main's other ports. The tap reads the macro for it, but nothing is
written, logged or answered, and ``rvalid`` stays 0 in S+1.

In split mode ``ready`` is 1 out of reset, and the checker's port works the same way on its
own macro.

Retire trace and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``retire_t`` has one ``valid`` per retired instruction and is only compared. The interrupt
lines are levels. ``main_irq_o`` follows ``irq_i`` through the two-flop synchronizer, two
cycles late, and is forced to 0 while the registered mask of the side-effecting read record
is set
(see `Side-effecting reads`_). ``chk_irq_o`` is ``main_irq_o`` delayed by STAGGER, so the
checker never sees an interrupt that the main did not see.

TCM macro port
--------------

The TCM is a one-read, one-write synchronous RAM of 32,768 doublewords behind
``tcm_mem_req_o``. The testbench model must behave as follows:

- A read with ``re`` = 1 in cycle t returns the addressed doubleword on ``rdata`` in t+1.
  The block uses ``rdata`` only in the cycle after a read.
- A write with ``we`` = 1 in cycle t updates the bytes selected by ``wstrb`` at the end
  of t.
- A read and a write of the same address in one cycle may return any value. The block
  never uses it.

The main macro's read port carries the main's request straight through, gated by the
registered ``ready``. Its write port is driven from flops only, and the block never writes
data that it has read. For requests accepted in cycle t the ports carry the following:

.. list-table:: Main TCM macro port
   :header-rows: 1
   :widths: 22 26 52

   * - Request in t
     - Cycle t
     - Cycle t+1
   * - Load
     - ``re`` = 1, ``raddr`` = ``addr``
     - No write for this load. ``rdata`` goes to the main.
   * - Store
     - ``re`` = 1, ``raddr`` = ``addr``, the old doubleword
     - ``we`` = 1, ``waddr`` = ``addr``, ``wdata`` = the store's ``wdata``, ``wstrb`` = the
       store's ``strb``. The old doubleword is on ``rdata``.
   * - None
     - ``re`` = 0
     - No write for this cycle.

After the write of a store, the bytes selected by its ``strb`` hold its data and the other
bytes are unchanged, because the macro merges the bytes. The block forms the merged
doubleword itself only for the log entry and the forwarding register.

A request accepted in t+1 to the doubleword of a store accepted in t reads the macro in the
cycle of that store's write, so the block ignores ``rdata`` in t+2. It takes the store's
merged doubleword from the forwarding register instead, through a 2:1 mux whose select was
registered in t+1. This holds for loads and stores, for every pair of strobes and for any
run of back-to-back stores to one doubleword, and it needs no stall. A request two or more
cycles after a store reads the written doubleword from the macro.

During a rollback the read port is idle. A replay write writes one logged doubleword with
``wstrb`` = 8'hFF from flops, one per cycle, and never in the same cycle as a store's
write, because the replay starts only after the last accepted store has been written and
logged. In split mode the main macro is driven in the same way and nothing is logged.

The checker macro (``chk_tcm_mem_req_o``) is driven in split mode only. A checker load or
store accepted in cycle t appears on the macro port in the same cycle, and load data
returns in t+1.

Peripheral port
---------------

The main's AXI4 port ends in the commit buffer, which owns the system master
``axi_req_o``. Its behaviour depends on the mode. Every AXI4 rule holds on both sides. The
rules below apply in rollback mode unless a paragraph says otherwise.

Every ready and response that the buffer drives toward the main comes from a register, and
so does every valid, payload and ready on ``axi_req_o`` and every access on
``main_can_reg_o``. A request is therefore decided from registered state. A ready is either
1 already when its valid rises, or rises at the earliest in the cycle after.

Handshakes at the main's port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer decides the readies of cycle c+1 at the end of cycle c, from its state after
the transfers of c. A request that the buffer accepts never waits inside the block for a
checkpoint, a commit or a page. A request that must wait stays presented at the port with
its ready at 0.

.. list-table:: Main port handshakes in the lockstep modes
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Value in cycle c+1
   * - ``aw_ready``
     - 1 when the port is open and, at the end of c, the buffer holds at most 31 writes
       and at most 112 beats, an AW accepted in c included. An entry and CB_MAX_BURST
       beats are then free, whatever AWLEN the next AW carries. ``aw_ready`` is also 0 in
       every cycle in which ``main_ctrl_o.snap_req`` is 1.
   * - ``w_ready``
     - 1 when the port is open and an AW accepted in c or earlier still has W beats to
       come. The first beat of a write is accepted at the earliest in the cycle after its
       AW, and its beats are never stalled after that.
   * - ``ar_ready``
     - Decided as `Reads`_ describes, and 0 in every cycle in which
       ``main_ctrl_o.snap_req`` is 1.
   * - ``b_valid``, ``b``
     - The B register (see `Writes in rollback mode`_). Once shown, a B stays shown with
       its payload unchanged until ``b_ready``, also across a rollback start or a fatal
       fault, up to the half reset (see `Reads after a rollback`_).
   * - ``r_valid``, ``r``
     - The head of the two-beat R register (see `Reads`_), held in the same way as B.

Command entries are taken and freed in acceptance order (see `Held command check`_). A
write has finished when its bus B has been absorbed, an error burst when the release has
passed it, a write to the CAN window when its last access to the controller copies has been
answered, and a dropped write when it is dropped. An entry becomes free only once its own
write and every older write have finished, so the writes that the ``aw_ready`` rule counts
are every write from the oldest unfinished one to the newest accepted one. A bus B taken
from ``axi_req_o`` in cycle b passes the B queue in b+1 and frees the entry at the end of
b+2, so a write counts until the end of b+2, and a full buffer freed by that B raises
``aw_ready`` in b+3 at the earliest. The last access of a window write takes the same two
cycles. A read held only by the page of that write is accepted from b+3 too. Its beats occupy
the beat RAM from its AW acceptance until they are read for the held beat check (see `Held
beat check`_).

The port is closed, with every ready at 0:

- in R0, because the ready registers leave reset at 0. The first request of the main is
  accepted at the earliest in R0+1, the cycle in which ``main_rst_no`` rises,
- from S+1 up to and including H+1, where S is the rollback start and H is the cycle in
  which the main's ``halt`` falls at the release,
- from S+1 until ``rst_ni``, where S is the cycle in which fault collection first sees a
  fatal fault (a mismatch in fail-silent mode included),
- from M+1 up to and including H+1, where M is the cycle of the main's ``snap_ack`` of a
  mode-change checkpoint and H is the cycle in which the main's ``halt`` falls at the release
  of that change (for a lockstep entry, the release after the restore), in every mode,
  split mode included.

A request that waits at the boundary of a mode-change checkpoint is therefore accepted
only after the release, in the new mode, and belongs to the interval after the mode-change
checkpoint. Every request of an older instruction has been accepted by the ``snap_ack``
cycle (see `Snapshot boundary`_), so nothing that the change waits for is held behind the
closed port. If a rollback or a fatal fault ends the change instead, the rule for that
event applies as well.

No AW or AR is accepted while ``snap_req`` is 1, so none is accepted in a ``snap_ack``
cycle, and a request waiting at the boundary belongs to the next interval.

A ready is a register, so it can still be 1 in S. A handshake of the main in S has no
effect. The AW, W beat or AR is discarded, and it is never held, issued or counted,
because both halves are reset from S+8 and present the request again only from a restored
state.

Writes in rollback mode
~~~~~~~~~~~~~~~~~~~~~~~

A write is held until the interval it was accepted in has committed.

- The buffer holds at most 32 writes and 128 beats. Accepting AW reserves the entry and
  the beats of the whole burst, so the W beats of an accepted AW are never stalled. The
  buffer does not take W beats ahead of their AW.
- Every write is answered with OKAY, whatever the bus later answers. The B of a write is
  loaded into the B register at the end of the cycle in which its WLAST is accepted at
  the earliest, so ``b_valid`` rises at the earliest in the cycle after WLAST. B follows
  acceptance order, and ``b_valid`` stays 1 until ``b_ready``.
- From the rollback start S nothing is loaded into the B register, and no B of a write
  accepted before S is presented later. A B that the register presents in S stays
  presented from S+1, with the same ID and response, until the main's ``b_ready`` or until
  the half resets are asserted, whichever comes first. The register is empty from the
  first cycle in which ``main_rst_no`` is 0, so the main never sees ``b_valid`` fall
  before its handshake while it runs. The same holds from the cycle in which fault
  collection first sees a fatal fault, whose hold asserts the half resets until
  ``rst_ni``.
- A write belongs to the interval that is open when the main's port accepts its AW. An AW
  accepted in a ``snap_ack`` cycle would belong to the closing interval, but ``aw_ready``
  is 0 while ``snap_req`` is 1, so a write waiting at the boundary is always accepted after
  it and belongs to the next interval. Every W beat of a write of the closing interval
  is accepted by the ``snap_ack`` cycle, because a core reaches a boundary only with older
  requests accepted in full.
- The buffer is *full* when it holds 32 writes or more than 112 beats. A full buffer stalls
  AW alone. While it holds a write of an uncommitted interval it also requests a
  checkpoint. The stalled write is younger than the next boundary, so that checkpoint can
  complete, and its commit frees room.

Writes are *released* to ``axi_req_o`` in acceptance order once their interval has
committed, each exactly once. The AW fields and the W beats (data, strobes, last) leave
unchanged, in the same order. The first release of an interval's write is in the cycle
after the commit at the earliest. Release order is also AW order on ``axi_req_o``, and W
beats follow their AW order, as AXI4 requires. The first W beat of a write is presented at
the earliest in the cycle after its AW. A released write is not waited for before the next
one is released. B responses from the bus are absorbed (``axi_req_o.b_ready`` is 1 from R0
in the lockstep modes). A B response other than OKAY raises the informational fault
IRQ_BUS_ERR, which fault collection sees in the cycle after the bus B, and is not reported
to the core.

A rollback drops every write of an uncommitted interval from the cycle it starts. Released
writes keep draining.

Error bursts
~~~~~~~~~~~~

In both lockstep modes a write of more than 16 beats (AWLEN > 15) is accepted, its beats are
taken and discarded, and it is answered SLVERR in its place in the B order. It takes a
command entry but no beat space, and it never reaches the bus or the CAN copies. In rollback
mode a read burst (ARLEN > 0) that starts in a side-effecting window is answered with
ARLEN+1 SLVERR beats, the last with ``last`` = 1, and never reaches the bus.

Reads
~~~~~

Reads pass to ``axi_req_o`` with every AR field unchanged, in acceptance order, and R beats
return to the main unchanged, in arrival order. An accepted read enters a two-read queue
and is presented on ``axi_req_o`` at the earliest two cycles after its acceptance. A read
that starts in a side-effecting window first waits for its compare (see `Side-effecting
reads`_), and no other read is accepted meanwhile. At most 15 reads are outstanding, from
acceptance until the last R beat has been taken from the bus or the CAN copies.

``ar_ready`` in cycle c+1 is decided at the end of cycle c:

- If an AR is presented in c and not accepted, ``ar_ready`` is 1 in c+1 exactly when that
  read may be accepted with the state at the end of c. It must not be held by the page
  rule or the side-effecting rule, the queue must have room, fewer than 15 reads may be
  outstanding, and no read may be waiting for its compare.
- Otherwise ``ar_ready`` is 1 in c+1 only when any read would be accepted. That needs the
  queue room and the outstanding limit above, no read waiting for its compare, no write
  holding a page for reads (see `Page ordering`_), no pending read record, and, in
  rollback mode, SE_EN at 0.

A read that can be held is therefore decided in its first cycle at the port and accepted
at the earliest in its second. A held read stays presented at the main's port with
``ar_ready`` = 0. Reads behind it wait too, because AXI4 presents one AR at a time. A core
never has a held read accepted.

Every R beat toward the main, from the bus, from the CAN copies or from the read record,
passes the two-beat R register. A beat taken from ``axi_req_o`` in cycle r is presented to
the main from r+1 at the earliest. An SLVERR burst (see `Error bursts`_) or an answer from
the read record starts at the earliest two cycles after its AR is accepted.
``axi_req_o.r_ready`` is a register. It is 1 from R0, and in cycle c+1 it is 1 when the R
register holds at most one beat at the end of c, or under a fatal hold. A response to be
discarded (see `Reads after a rollback`_) is taken only while ``r_ready`` is 1, and it never
enters the R register.

Page ordering
~~~~~~~~~~~~~

A write *holds its page* (AWADDR bits 31:12) for reads from its AW acceptance cycle up to
and including the cycle after its bus B is absorbed, or until a rollback or a fatal fault
drops it. A write to the CAN window holds its page in the same way, with its last access to
the controller copies in place of the bus B. The bus B of a split write is absorbed when it
enters the B register toward the main. An error burst holds no page. A read whose
ARADDR lies in a held page is not accepted until no write holds that page, so a read that
waits only for a write whose bus B comes in cycle b is accepted at the earliest in b+3. The
read raises a checkpoint request while it waits, because in rollback mode the writes leave
only after a commit. Reads to other pages may pass held writes, and their order against
those writes is free. A driver that writes a control register and then reads its status in
the same page sees its own write. A read burst answered with SLVERR (see `Error bursts`_)
is not held by the page rule, so it can be accepted while a write holds its page. It
reaches no device and returns no data.

The rule holds in every mode, for every write that holds a page, whatever mode it was
accepted in. In particular a read presented right after a change into split mode waits for
the committed writes still queued ahead of it, although their B responses were given to the
main before the change. Split writes take entries behind those writes and hold their pages
in the same way.

In the AW acceptance cycle of a write, a read is compared with the AW at the main's port.
From the next cycle the write's page is compared as stored with its command (see `Held
command check`_), without a decode. Besides the page, these stored bits of an entry decide
whether its write holds a page, and none of them is decoded for the page rule:

- the error-burst flag of the fill side (see `Held command check`_),
- the split flag, which is kept twice, as the flag and its complement,
- the finished flag, which is cleared in the acceptance cycle and set when the write
  finishes, and which is kept twice, as the flag and its complement,
- the decoded error-burst flag of the release, which frees the entry of an error burst.

Each entry has a page parity bit of its own, formed in the acceptance cycle over AWADDR
bits 31:12 at the port, the error-burst flag and the split flag, and kept next to the
command word. Three checks run in every cycle for every entry from the cycle after its
acceptance until its entry is freed:

- The *parity check* is the parity over the 20 stored page bits, the error-burst flag, the
  split flag and the parity bit. While it fails, the write holds every page for reads
  until its finished flag is set or its entry is freed, whichever comes first, also when
  its error-burst flag is set.
- The *split check* compares the two copies of the split flag. While they differ, the write
  holds every page for reads as under a failed parity check, and the split flag that the
  fill side, the B toward the main and the release act on is the parity over the stored
  page, the error-burst flag and the parity bit.
- The *finished check* compares the two copies of the finished flag. While they differ,
  the write holds every page for reads until they agree again or its entry is freed.

An entry whose write has left on the bus or to the window waits for its bus B or its last
window access. The decoded error-burst flag frees an entry only while it waits for neither.
Where the two copies of the finished flag differ, the entry counts as finished for freeing
once its write has left in full and waits for neither.

One flipped bit of any of these, the page parity bit included, therefore never lets a read
pass a write to its page. It can only hold reads to other pages, until that write's B or,
when the flipped bit is a finished flag of a write that has already finished, until its
entry is freed. A write whose decoded error-burst flag is flipped after it has left holds
its own page until its B as before. A write with one flipped copy of its split flag is
handled and released as if nothing had flipped, apart from the page holds.

A failed parity, split or finished check is not counted and raises no fault or interrupt,
because it can only delay reads. An upset of a stored page bit that is still there when
the command is taken is seen by the command check like an upset of any other command bit.

Side-effecting reads
~~~~~~~~~~~~~~~~~~~~

Software marks up to four side-effecting windows. An address A is in window i when
SE_EN bit i is 1 and (A & SE_MASKi) equals (SE_BASEi & SE_MASKi). A read *starts in a
window* when its ARADDR is in one. The windows apply in both lockstep modes and are ignored
in split mode.

A device behind a window may change state when it is read, so a read that starts in a
window reaches it only after the comparator has cleared the read. Let t be the cycle in
which the main's port accepts the read. The checker presents the same AR in t+2, so a
divergence of its fields is seen by fault collection in t+4. Then:

- if fault collection sees no fault in t+1 up to and including t+4 (no rollback start, no
  mismatch or self-test miss, and no other fatal fault), the read enters the read queue
  at the end of t+4 and is presented on ``axi_req_o`` from t+6 at the earliest,
- if it sees one in any of those cycles, the read is dropped. It is never presented on
  ``axi_req_o`` or ``main_can_reg_o``, it allocates no record, and it is not counted for
  the per-ID discard (see `Reads after a rollback`_).

A fault seen in t itself closes the port, and the handshake of t is discarded (see
`Handshakes at the main's port`_). ``ar_ready`` is 0 from t+1 up to and including t+4, so
the next read is accepted at t+5 at the earliest and is queued behind this one. Reads that
do not start in a window are not delayed. An upset that changes the address or ID of a
waiting read before it is accepted is therefore seen before the read can reach a device.

In fail-silent mode the compare wait is all that the windows do. It applies to single-beat
reads and bursts alike, and there is no checkpoint request, no wait for earlier writes
beyond the page rule, and no record. A fault in t+1 to t+4 is fatal there, so a dropped
read is never presented again.

In rollback mode a single-beat read that starts in a window is held at the port and raises
a checkpoint request. It is accepted in cycle c+1 only when at the end of c both hold:

- a checkpoint whose ``snap_ack`` came while the read was presented has committed, and
- every write accepted before the read has its B response from the bus,

and ``snap_req`` is 0 in c+1.

The accepted read then waits for its compare as above. In the cycle in which it enters the
read queue (t+4) the buffer allocates the *read record*, tagged with the last committed
checkpoint. The record keeps every AR field as it is issued: ID, address, length, size,
burst, lock, cache, protection and QoS. The bus response fills the record with RDATA and
RRESP if the record still lives when it arrives, and is passed to the main unless a
rollback has started since the issue. The device sees an issued read exactly once, even
when a rollback or a fatal fault follows at any point.

The record lives until the first commit of a checkpoint whose ``snap_ack`` came after t,
in t+1 or later, the compare wait included. It does not wait for the bus response or for
the main's R handshake. A rollback while the record lives restores a checkpoint whose
snapshot came before the read, so the core will present the same read again, and the
record becomes *pending*. A commit in the rollback start cycle S stands. If it frees the
record, the restored state follows the read and nothing is pending. The *re-run read* is
the first read that the main presents while the record is pending and that starts in a
window. Then:

- a re-run read whose AR fields all equal the record is answered from it (RDATA and RRESP
  from the record, RID from the AR, ``last`` = 1) and is not sent to the bus. It needs no
  new checkpoint and no compare wait, and it waits at the port until the record is filled
  if the bus has not answered yet,
- a re-run read with any AR field different from the record is never accepted, and the
  fault is fatal (CAUSE_SE_REPLAY). Let c be the cycle in which it is first presented, or
  H+1 if it is already presented then, where H is the cycle in which the main's ``halt``
  falls at the release. Fault collection sees the fault in c+1, the first cycle in which
  ``ar_ready`` could have been 1 for the read, so ``err_o`` shows it in c+2,
- reads that do not start in a window are handled as usual while the record is pending.

No commit frees a pending record. The record stops being pending when the re-run read is
accepted, and it then lives until the first commit of a checkpoint whose ``snap_ack`` came
after that acceptance. A rollback before that commit makes it pending again.

``main_irq_o`` is 0 from the cycle after a rollback start S that finds a living record
(S+1) up to and including the cycle h in which the main takes the answer from the record
(its R handshake), so that no interrupt can divert the re-executed path before the read.
This is the *mask*. The checker sees the same mask STAGGER cycles later. A commit that frees
the record before that handshake does not end the mask. A rollback start S that finds no
living record ends any mask from S+1.

There is one record. A second side-effecting read needs a checkpoint whose ``snap_ack``
came while the second read was presented. That is after the acceptance of the first read
(after a rollback, of its re-run read), so the first record is freed at the latest by the
commit of that checkpoint, in the cycle in which the second read can first be accepted.

Fail-silent and split mode keep no record, and a mode change never discards one. A change
to fail-silent or split mode, from rollback mode or from voting, waits while the mask is on
and requests its mode-change checkpoint only after h (see `Changes after a rollback`_ for
the cycles). Its ``snap_ack`` therefore follows the re-run read's acceptance, so its commit
frees the record if no earlier commit has, and the re-run read is answered from the record.
Any other living record belongs to a read accepted before the change's ``snap_ack``, and the
same commit frees it. The commit buffer works in voting as in rollback mode, so a change
between rollback mode and voting, in either direction, does not wait for the mask and keeps
the record. Its commit frees a pending record only if the re-run read was accepted before
its ``snap_ack``. Otherwise the record stays pending, the mask stays on, and the re-run read is
answered from the record in the new mode.

The restore of an entry into voting, and that of a resynchronization, starts no rollback
and leaves the record as it is. It restores the checkpoint that has just committed. If the
re-run read was not accepted before that checkpoint's ``snap_ack``, the restored state
precedes it, the record stays pending and the mask on, and the re-run read that the main
presents after the release is answered from the record. If it was accepted before, that
commit has freed the record, and the main takes the answer (h) before the half resets,
because they wait until every read that the main has open is answered. An outvote while a
change waits turns it into a resynchronization, which does not wait for the mask, and the
change waits again after the resynchronization's release while the mask is on.

Software must not change SE_BASEi, SE_MASKi or SE_EN while a record is pending, because the
block does not refuse such a write. A re-run read that no longer starts in a window is an
ordinary read and reaches the device a second time. The record then stays pending and the
mask on until the next read that starts in a window, which is taken as the re-run read, and
a change to fail-silent or split waits as long.

Reads after a rollback
~~~~~~~~~~~~~~~~~~~~~~

Outstanding reads are not waited for at a rollback. Every read issued before the rollback
start S has its response discarded, whenever it arrives, and neither half ever sees it. A
read handshake in S is discarded with the request (see `Handshakes at the main's port`_),
so it is never issued, and a read that waits for its compare in S is dropped. The buffer
counts the reads issued before S per ID, queued ones included, and discards that many
responses of each ID, which the AXI4 ordering within one ID makes safe. The only exception
is a side-effecting read whose record the rollback finds, because its response fills the
record.

The responses toward the main obey the AXI4 rule that a valid stays until its handshake.
The same rule holds for the R register and for the B register:

- From S on, nothing new is loaded into either register. A response that the main is shown
  in S is the only one it can still be shown. The second beat of the R register, which is
  not shown in S, is dropped at the end of S.
- A response shown in S stays shown, with its payload unchanged, until the main's
  handshake or until the end of S+7, whichever comes first. The half resets are asserted
  from S+8, so ``r_valid`` and ``b_valid`` are 0 in every cycle in which ``main_rst_no``
  is 0, and the main never sees a valid withdrawn before its handshake.
- A handshake of the main from S on changes nothing in the block. It does not count as the
  answer of a read record, because the halves are reset and restart from a state from
  before it.
- From the end of the hold until the release no response is presented to the main.

A fatal fault follows the same rule, with S the cycle in which fault collection first sees
it. The half resets are then asserted from S+2, so a response shown in S stays shown until
its handshake or the end of S+1, and no response is presented again until ``rst_ni``. In
both cases the rule is tied to the main's reset: a response is dropped at the end of the
cycle before ``main_rst_no`` falls.

The checker's R and B are the main's, delayed by STAGGER cycles through the delay line, in
every lockstep mode. They carry no handshake rule of their own. An upset can hold the
checker's ``r_ready`` or ``b_ready`` at 0 while the main takes the response, and the
checker then sees the valid fall without a handshake. That difference is a mismatch of the
ready slice, found as any other. A response taken by the main between S and its reset is
seen by the checker STAGGER cycles later in another state, which the comparator ignores,
because it is re-armed only after both halves have held reset long enough for the delay
line and both compare stages (see `Second fault and repeats`_).

The system master at a rollback or fatal fault
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AR, AW or W beat already presented on ``axi_req_o`` stays presented with stable fields
until the bus accepts it, through a rollback and through a fatal fault. So does a read in
the queue, which is presented in its turn. A released write always completes all its
beats. Responses to reads that belong to a rolled-back interval are discarded, and in a
fatal fault every response is discarded.

Fail-silent mode
~~~~~~~~~~~~~~~~

Writes are accepted and answered as in rollback mode, with the same buffer limits and the
same handshake rules, but a write is released once the comparator has cleared it. The last handshake of a write is its WLAST,
because W beats are accepted only after their AW. If that handshake is in cycle t, the
write is released in cycle t+5 or later, and only if fault collection has seen no
mismatch, self-test miss or other fatal fault up to and including t+4. Each of these is
fatal in fail-silent mode and drops every write not yet released. Reads obey the page
rule. A read that starts in a side-effecting window waits for its compare and is dropped by
a fault before then (see `Side-effecting reads`_). It needs no checkpoint and has no
record.

Split mode
~~~~~~~~~~

The buffer is a registered pass-through in both directions, with AXI4 order kept. There is
no write hold and no burst limit. The page rule holds as in the lockstep modes (see `Page
ordering`_), for split writes and for writes from before the change that are still queued.
``aw_ready`` needs a free command entry only, and ``w_ready`` may also be 0 while the
release stage toward ``axi_req_o`` is short of room. A read is accepted on the blind rule of `Reads`_. Writes do not wait in the
beat RAM, and the held beat check does not apply (see `Held beat check`_). Bus B responses,
including errors, reach the main at the earliest two cycles after the bus B, and R beats
one cycle after the bus R. The CAN window stays decoded on the main's path.

CAN register window
~~~~~~~~~~~~~~~~~~~

The registers of the CAN controller copies are reached through a 64 KiB window on the
main's AXI4 path, behind the commit buffer, at CAN_WIN base (bits 31:16) when CAN_WIN bit 0
is 1. Only address bits 11:0 reach the copies, so the window repeats every 4 KiB. A write
goes to the CAN copies when its AWADDR lies in the window in its AW acceptance cycle, and a
read when its ARADDR lies in the window in its AR acceptance cycle. A later change of
CAN_WIN does not change the target of a held write or a queued read.

- A write to the window is held, accepted and answered like any other write. When it is
  released, it does not go to ``axi_req_o``. Instead ``main_can_reg_o`` carries one access
  per beat, one cycle each, with the beat's address (see `Window beat addresses`_), its
  data and its strobes. Release order holds across bus writes and window writes.
  Completion order between the two targets is free.
- A read of the window obeys the page and side-effecting rules, then ``main_can_reg_o``
  carries one read access per beat at the beat's address, and ``main_can_reg_i.rdata`` in
  the next cycle is returned to the main with OKAY.
- In the lockstep modes a released window write does not wait for the B response of an
  older bus write. In split mode a window write starts only once every older bus write has
  its B response, and a bus write is released only once an older window write has been
  answered, so that the B responses reach the main in AXI4 order.
- ``main_can_reg_o`` comes from a register. ``chk_can_reg_o`` carries the same accesses
  exactly STAGGER cycles later, in every mode, so the checker copies receive each committed
  write and each read. Only the main copies answer.
- Window accesses from the checker half in split mode are not decoded and go to
  ``chk_axi_req_o``.

Bursts on ``main_can_reg_o`` are never interleaved. A read of the window makes ARLEN+1
accesses and *holds* ``main_can_reg_o`` from its first access up to and including its last,
also in cycles in which it waits for the main to take its R beats. A released window write
waits until the cycle after the last access of a read that holds ``main_can_reg_o``, and a
read waits until the cycle after the last access of a window write that has started. When
the first access of a read and that of a released window write would fall in one cycle, the
write goes first. The wait of a window write behind reads enters its release bound (see
`Release bound`_).

Window beat addresses
~~~~~~~~~~~~~~~~~~~~~

Each beat of a window burst is one access at the address that AXI4 defines for that beat.
Reads and writes follow the same rule, from the fields of the AR or of the AW. A is the
start address, N = 2^SIZE is the number of bytes per beat and L = LEN+1 is the number of
beats. Aligned(X) is X with its bits below N cleared.

.. list-table:: Address of each window beat
   :header-rows: 1
   :widths: 22 18 60

   * - BURST
     - Beat 0
     - Beat k+1, from the address X of beat k
   * - FIXED (0)
     - A
     - X
   * - INCR (1)
     - A
     - Aligned(X) + N
   * - WRAP (2)
     - A
     - Aligned(X) + N, with the address bits below L*N taken modulo L*N, so every beat
       stays in the L*N-byte block that contains A

An INCR burst with an unaligned start therefore keeps A for beat 0 only, and beat 1 is the
next multiple of N. A WRAP burst is as AXI4 defines it only when L is 2, 4, 8 or 16 and A is
a multiple of N. For example, an INCR burst of 4-byte beats from 0x013 accesses 0x013,
0x014, 0x018, and a WRAP burst of four 8-byte beats from 0x018 accesses 0x018, 0x000, 0x008,
0x010.

The commit buffer checks a bus burst for its length only (see `Error bursts`_). It passes
the burst type, size and start address to the bus unchanged and leaves their AXI4 rules to
the slave. The window rejects no burst either. A burst that breaks these rules is accepted,
answered and timed like any other burst of its length, and raises no fault. These bursts
are stepped as INCR:

- a burst of the reserved type 3,
- a WRAP burst whose L is not 2, 4, 8 or 16,
- a WRAP burst whose A is not a multiple of N.

A FIXED burst of more than 16 beats and a SIZE wider than the 8-byte data bus are also
outside AXI4. They follow the table as it stands.

Only address bits 11:0 of a beat reach the copies, and only these bits are stepped. An INCR
burst that crosses a 4 KiB boundary, which AXI4 forbids, therefore continues from offset 0
of the same 4 KiB that the copies decode. The window does not detect the crossing, because
keeping a burst inside its 4 KiB is the master's duty.

Held beat check
~~~~~~~~~~~~~~~

Held W beats wait in the commit buffer's beat RAM after the comparator has cleared them,
for up to a whole interval, and no later compare would see an upset there. Every stored
beat therefore carries SECDED over its 64 data bits and 8 strobes (see `SECDED`_). This
holds in both lockstep modes and for writes to the CAN register window. In split mode
writes pass through without waiting in the beat RAM, because split mode has no burst limit,
and their beats are not checked. Error bursts store no beats and are not checked.

The beats are checked as they are read for release, in release order and at most one per
cycle, once the write's command has been decoded (see `Held command check`_). A write may
leave from cycle R:

- in rollback mode, the cycle after the commit of its interval,
- in fail-silent mode, cycle t+5, with t as defined in `Fail-silent mode`_.

Beat 0 of a write is read at the earliest in the cycle after its command is decoded, and
every later beat at the earliest in the cycle after the beat before it in release order. A
beat is read in the first such cycle c in which, at the end of c-1, fewer than 20 beats
have been read that have neither entered the W register of ``axi_req_o`` nor been carried
on ``main_can_reg_o``. A beat enters the W register at the end of the cycle before it is
presented on ``axi_req_o``, and a window beat counts as carried in the same way, at the end
of the cycle before its access is presented on ``main_can_reg_o``. An uncorrectable beat,
which never leaves, stops counting at the end of the cycle before its E. At most 20
checked beats therefore wait to be taken by the bus or the CAN copies, and one more waits
in the W register. Fault collection sees the result of
a beat read in cycle c in its E = c+3.

A write is *presented* in cycle P, the cycle of its AW on ``axi_req_o`` or, for a write to
the CAN register window, of its first access on ``main_can_reg_o``. P is the latest of:

- the cycle after the E of its last beat,
- the cycle after P of the bus or window write before it in release order,
- for a bus write, the cycle after the AW before it on ``axi_req_o`` was accepted,
- for a window write, the cycle after the last W beat before it in release order was
  accepted,
- for a window write, the cycle after the last access of the burst before it on
  ``main_can_reg_o`` (see `CAN register window`_).

A write with an uncorrectable beat is therefore never presented. Each W beat is presented
in the latest of the cycle after its AW was first presented and the cycle after the W beat
before it on ``axi_req_o`` was accepted. A window write makes one access per beat in
consecutive cycles from P.

When every older write has left in full before R (an error burst counts as left once its
command has been taken), beat i of a write (i from 0 to AWLEN) is read in cycle R+2+i and
fault collection sees its result in E = R+i+5. The AW is then presented in R+AWLEN+6 and
its first W beat in R+AWLEN+7. While the bus is ready, the beats of consecutive bus writes
still leave at one per cycle.

A beat with one flipped bit, check bits included, leaves corrected in its own place in the
burst, with the data and strobes that the main wrote, and takes no longer than a clean
beat. The correction is an informational event in its E and counts once in CNT_CORRECTED.

A beat with two flipped bits is uncorrectable. It is a fatal fault with cause
CAUSE_CB_UE, seen by fault collection in its E, so ``err_o`` starts the fatal pattern
in E+1 and ``rst_req_o`` and IRQ_FATAL follow from E+1. In addition:

- neither this beat, nor any other beat or the AW of its write, nor any later write in
  release order is ever presented on ``axi_req_o`` or ``main_can_reg_o``,
- every write before it in release order leaves in full,
- no later beat is checked or counted, and the write and every later one stay held until
  ``rst_ni``.

A presented AW therefore never has an uncorrectable beat, and the rule that a presented
write completes all its beats (see `The system master at a rollback or fatal fault`_) is
never in conflict with the check. If another fatal fault came first, the writes that still
leave are checked in the same way. A corrected beat is then still counted, and an
uncorrectable one stops the release there without a new fault event.

A beat is read only once its write may leave. A write that a rollback or a fatal fault
drops is never read, so an upset in its beats is neither counted nor reported. Once
checked, a beat waits in registers until the bus or the CAN copies take it, and the check
does not cover that wait.

The beat RAM has 128 words of 80 bits, {check[7:0], strb[7:0], data[63:0]}. An accepted
write of up to 16 beats takes AWLEN+1 consecutive words, modulo 128, in acceptance order
from word 0 after reset. When a rollback or a fatal fault drops writes, the next accepted
write starts at the first word of the oldest dropped write that took words. If none of
them took words, the next write starts where it would have without the drop.

The beat RAM is never read and written at one word in the same cycle, because its macro
leaves that access undefined. A beat is read only after the last beat of its write has been
accepted, so the word read was stored in an earlier cycle. A beat is stored in the next word
reserved for the write being filled, and at most 128 words are reserved counting from the
oldest word not yet read. The word written in a cycle therefore lies 1 to 127 words after
the word read in it, modulo 128. Error bursts and split writes store nothing, window writes are stored
and read like bus writes, and a drop moves the next store back only as far as the word
after the last committed write.

Held command check
~~~~~~~~~~~~~~~~~~

A held write's command waits in the commit buffer as long as its beats do, and the release
acts on its fields, so it is protected in the same way. In both lockstep modes every
accepted write, error bursts and writes to the CAN register window included, keeps its AW
fields and its tags in one 80-bit command word. The word has 72 payload bits and 8 check
bits of the (80,72) Hsiao code of the beats (see `SECDED`_). Payload bit j takes the place
of bit j of a beat's {strb, data}, so the check-bit equations are the same. The word is
formed from the AW fields and tags of the acceptance cycle and is written at the end of
that cycle. In split mode writes pass through without being held, and the check does not
apply.

.. list-table:: Command word
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Content
   * - 3:0
     - ``qos``
     - AWQOS
   * - 6:4
     - ``prot``
     - AWPROT
   * - 10:7
     - ``cache``
     - AWCACHE
   * - 11
     - ``lock``
     - AWLOCK
   * - 13:12
     - ``burst``
     - AWBURST
   * - 16:14
     - ``size``
     - AWSIZE
   * - 24:17
     - ``len``
     - AWLEN, all eight bits, also for an error burst
   * - 56:25
     - ``addr``
     - AWADDR
   * - 60:57
     - ``id``
     - AWID
   * - 61
     - interval
     - The commit buffer's interval tag in the acceptance cycle. It is 0 when the block
       leaves reset and switches in every ``snap_ack`` cycle of the main. A write accepted
       in that cycle takes the value from before the switch.
   * - 62
     - CAN target
     - 1 when the write goes to the CAN controller copies (see `CAN register window`_).
   * - 63
     - error burst
     - 1 for a write of more than 16 beats (see `Error bursts`_).
   * - 70:64
     - beat base
     - Beat RAM word of the write's first beat. An error burst stores the word at which a
       write with beats accepted in its place would have started.
   * - 71
     - reserved
     - 0
   * - 79:72
     - check
     - SECDED check bits over bits 71:0.

Bits 60:0 are the AW as a packed ``axi_ax_t``. The command store holds 32 such words, one
per entry, in flops of the commit buffer's write side. Next to each word it keeps the page
parity bit of `Page ordering`_, outside the SECDED code. The testbench flips bits in them,
and in the other per-entry bits that `Page ordering`_ lists, through hierarchical paths
that its configuration names, one for each array. Those paths are not part of the port
interface. A bit flipped before the end of the acceptance cycle is overwritten by the new
word, and a bit flipped at any later time is an upset of the stored word.

Entries are taken and freed in acceptance order, from entry 0 after reset, modulo 32. A
write has *finished* when one of these holds:

- a bus write, its bus B has been absorbed,
- an error burst, its command has been decoded and the release has passed it,
- a write to the CAN window, its last access to the controller copies has been answered,
- any write, a rollback or a fatal fault has dropped it.

An entry becomes free only once its own write and every older write have finished. The
writes that ``aw_ready`` counts against the limit of 32 are therefore every write from the
oldest unfinished one to the newest accepted one, finished or not. A write that finishes
early keeps its entry, and the stored page of every write stays in place at least until its
B. When a rollback or a fatal fault drops writes, the next accepted write takes the entry of
the oldest dropped write.

The command of a write is decoded in a stage of its own before any of its fields is used,
for every kind of entry (bus write, CAN window write, error burst). Commands are taken from
the store in release order, at most one per cycle. The command of a write w is taken in
cycle T(w), the latest of:

- R(w), the cycle from which w may leave (see `Held beat check`_),
- the cycle after the command before it in release order was taken,
- when the write before it has beats, the cycle before the last of them is read.

The word that is decoded is the stored word as it is at the end of T(w). A bit flipped in
T(w) or earlier is seen by the check, and a bit flipped later is not. The command is
decoded in T(w)+1, and fault collection sees the result in E = T(w)+2. The decode thus
overlaps the read of the last beat of the write before it, and the beat reads go on
without a bubble. At most two commands are decoded ahead of their beat reads, the one
whose beats are being read and the next one. When every older write has left in full
before R, the command is taken in R, its E is R+2 and its beat 0 is read in R+2.

For example, in rollback mode an interval that commits in C holds w1 (AWLEN 15) and then w2
(AWLEN 0), so R = C+1 for both. The command of w1 is taken in C+1 and its beats are read
from C+3 to C+18. The command of w2 is taken in C+17, its E is C+19 and its beat is read in
C+19. Bits of w2's word flipped in C-20 and in C+4 are both seen, so the command is
uncorrectable and ``err_o`` starts the fatal pattern in C+20.

The corrected fields alone decide:

- whether the entry is skipped as an error burst,
- which beat words are read,
- whether the beats go to the bus or to the CAN copies, and at which addresses,
- the AW presented on ``axi_req_o`` and the accesses on ``main_can_reg_o`` and
  ``chk_can_reg_o``.

A command with one flipped bit, check bits included, leaves exactly as a clean one would,
with the fields and target that the main wrote, and takes no longer. A bus write whose
error-burst flag was flipped still leaves, and an error burst whose flag was flipped is
still skipped. The correction is an informational event in its E that raises
IRQ_CORRECTED. It counts once in CNT_CORRECTED, however long the write then waits for the
bus. Corrections of a command and of a beat, or of a log entry or slot, in one cycle are
added one per cycle as `Registers`_ describes.

A command with two flipped bits is uncorrectable. It is a fatal fault with cause
CAUSE_CB_UE, seen by fault collection in its E, so ``err_o`` starts the fatal pattern in
E+1. ``rst_req_o`` and IRQ_FATAL follow as for an uncorrectable beat (see
`Reset request and interrupt`_). The release stops at that write, as it does at an
uncorrectable beat:

- no beat of the write is read, checked or counted,
- neither the write nor any later write in release order ever appears on ``axi_req_o``,
  ``main_can_reg_o`` or ``chk_can_reg_o``,
- every write before it in release order leaves in full, with its beats checked as
  `Held beat check`_ describes,
- the write and every later one stay held until ``rst_ni``.

An error burst with an uncorrectable command is handled the same way. It would not have
left, but nothing after it leaves either. This holds in both lockstep modes, also while
committed writes drain during a rollback, and then the halves are not released.

The command after an uncorrectable command is never taken, and no command is taken in or
after the E of an uncorrectable beat. Every command that was taken is decoded, and its
result reaches fault collection in its own E, also when that E comes after the E of an
uncorrectable beat or command of an older write. A correction is then counted. The first
uncorrectable result to reach fault collection is the fatal event, and a later one makes
no new event.

A write whose command and one of its beats are both uncorrectable makes one fatal event, at
the command's E, because its beats are never read. The command of a later write can be
decoded while the last beat of an older write is read, so its E can come before the E of
that beat. The older write then still leaves in full unless one of its own beats is
uncorrectable, and then it stops at that beat. In every case the release stops at the
first uncorrectable command or beat in release order. If another fatal fault came first,
the commands of the writes that still leave are checked in the same way. A correction is
then still counted, and an uncorrectable command stops the release there without a new
event.

A command is taken only once its write may leave. A write that a rollback or a fatal fault
drops is never decoded, so an upset in its command is neither counted nor reported.

The check has these limits:

- The word is formed in the acceptance cycle. An upset in that cycle, in the AW fields on
  their way to the store or in the logic that forms the tags, is stored with a matching
  code and is not detected.
- Once decoded, the corrected fields wait in registers until the write has left, and the
  check does not cover that wait. The stored word is not read again, so an upset in it
  after T(w) is not counted.
- The commit buffer's pointers and counters (entry and beat pointers, the boundary of the
  committed writes, the beats received per write, the writes waiting for a B response or a
  window access with their AWIDs, the bus B register stage and the read record) are
  control state without a code. An upset there can drop, repeat or reorder writes, or
  finish the wrong write and so end a page hold early, and is not detected by this check.
- The fill side and the B toward the main use their own per-entry copies of AWLEN, AWID
  and the error-burst flag, written in the acceptance cycle. These copies have no code. An
  upset in them can take the wrong number of beats for a write or answer the main with a
  wrong ID or response, and is not detected. The page parity bit covers the error-burst
  flag for the page rule alone. The split flag is kept twice, and one flipped copy is
  restored from the page parity (see `Page ordering`_).
- The page rule (see `Page ordering`_) compares a read with the held writes' pages as
  stored, without a decode, and relies on the parity, split and finished checks instead.
  Two flipped bits among the page, the flags, their copies and the parity bit of one write
  can let a read pass it or restore a wrong split flag, and are not detected.

Release bound
~~~~~~~~~~~~~

A write that may leave is presented within a fixed number of cycles. For a write w, R(w)
is the cycle from which it may leave and P(w) the cycle in which it is presented (see
`Held beat check`_). A *stall cycle* is a cycle in which ``axi_req_o`` presents an AW or a
W beat that the bus does not accept in that cycle. These limits hold in both lockstep
modes:

- When every older bus or window write has left in full, P(w) is at most R(w)+AWLEN+8. In
  rollback mode that is at most AWLEN+9 cycles after the commit, and in fail-silent mode at
  most cycle t+AWLEN+13.
- Behind the bus or window write v that comes before w in release order, with a bus that
  accepts every AW and W beat in the cycle it is presented, P(w) is at most
  P(v)+max(AWLEN(v), AWLEN(w))+2. For a window write behind a bus write this second term
  is the latest of that cycle, the cycle after the last W beat before w in release order
  was accepted and the cycle after the last access of the window write before w, if there
  is one.
- Every error burst before w in release order that is taken in or after R(w), or in or
  after P(v) if that is earlier, adds one cycle.
- Every stall cycle after R(w), or after P(v) if that is earlier, adds one cycle, so with
  backpressure the bound counts only the cycles in which the bus takes what it is
  offered.
- For a window write, every cycle from R(w), or from P(v) if that is earlier, in which a
  read of the window holds ``main_can_reg_o`` (see `CAN register window`_) adds one cycle.

Put together, P(w) <= max(R(w)+AWLEN(w)+8, P(v)+max(AWLEN(v), AWLEN(w))+2) + e + s + r,
where e counts the error bursts, s the stall cycles and r the window read cycles above,
and the second term is taken as above for a window write behind a bus write. Without an
earlier bus or window write since reset, the second term is left out and e, s and r are
counted from R(w). For example, 31 error bursts and then w with AWLEN 0, all in
one interval that commits in C, give T(w) = C+32 and P(w) = C+38, within the limit of
C+1+8+31. A window write makes its accesses in consecutive cycles from P(w), one per beat.
The bound holds during a rollback and after an earlier fatal fault for every write that
still leaves, and it does not wait for B responses.

On an idle bus the rules of `Held command check`_ and `Held beat check`_ present a write
whose older writes have all left before R in R+AWLEN+6: two cycles for the command,
AWLEN+1 beat reads, three cycles to the result of the last beat and one for the AW
register. That is two cycles inside the first limit. A window write takes its first beat
together with its AW, so its first access comes in the same cycle. Behind v they present w
at most in P(v)+max(AWLEN(v), AWLEN(w))+1, one cycle inside the second. The exception is a
window write behind a bus write. Its first access waits until the W beats of every older
write have left, and the beats of v can follow those of older writes. For example, an
interval that commits in C holds a bus write u (AWLEN 15), a bus write v (AWLEN 1) and a
window write w (AWLEN 7), so R = C+1 for all three. On an idle bus P(u) = R+21 and
P(v) = R+23. The W beats of u leave from R+22 to R+37 and those of v in R+38 and R+39, so
P(w) = R+40 = P(v)+17.

Undo log
--------

Every store of the main half that the TCM port accepts in a lockstep mode takes a 16-bit
sequence number in its acceptance cycle. The numbers are a free-running count of accepted
stores, and their low 10 bits index the log RAM. The log entry of a store holds its
sequence number, its doubleword address and the doubleword as it was before the store.
The log keeps three marks in that count:

- *next*, the number the next accepted store will take,
- *base*, the first number after the last committed checkpoint,
- *mark*, the value of next at the end of the ``snap_ack`` cycle of the checkpoint in
  progress.

The *live* entries are those from base to next-1, whether or not they have reached the RAM.
A store accepted in the ``snap_ack`` cycle takes a number below mark and belongs to the
closing interval. At the commit, base moves to mark.

- With 768 or more live entries the log requests a checkpoint. The pair keeps running, and
  the remaining 256 entries absorb the stores until the commit.
- With 1,024 live entries at the start of a cycle ``ready`` is 0 in that cycle, so no store
  can make 1,025. The ``ready`` flop is set from the count that includes the stores
  accepted in the cycle before, so the store that makes 1,024 is followed by ``ready`` = 0
  at once.
- A rollback undoes every live entry with a number at or above the restored checkpoint's
  mark, newest first, writing the old doubleword back into the TCM. next is then set to
  that mark.
- In split mode stores are not logged, and base follows next.

The entry of a store accepted in cycle t is written into the log RAM in t+2, once the old
doubleword has been registered in t+1. Entries are protected by SECDED (see `SECDED`_). A corrected entry is counted. An
uncorrectable entry, or an entry whose sequence number is not the one expected, stops the
replay and is fatal (CAUSE_LOG_UE).

Checkpoints
-----------

Triggers
~~~~~~~~

A checkpoint is requested by any of:

- the checkpoint timer, which fires once CKPT_TIMER cycles after the last commit, rollback
  release or mode change (0 turns it off). A write that takes CKPT_TIMER from 0 to a
  non-zero value starts the count at the write,
- 768 or more live log entries,
- a read held by the page rule while a write of an uncommitted interval holds its page,
- a side-effecting read waiting at the main's port, until a checkpoint whose ``snap_ack``
  came while it waited has been taken,
- a full commit buffer (32 writes, or more than 112 beats) while it
  holds a write of an uncommitted interval,
- a write of 1 to CKPT_REQ bit 0,
- a mode change, after its waits (see `Changes after a rollback`_).

Checkpoints are taken in both lockstep modes. In split mode only a mode-change checkpoint is
taken. A register write takes effect at the end of its access phase, so the trigger of a
CKPT_REQ write arrives in the cycle after that phase. A timer or software trigger that
arrives while a checkpoint is in progress but before its ``snap_ack`` is served by that
checkpoint. If a rollback abandons that checkpoint, the
software request is not repeated. A trigger that arrives after the ``snap_ack``, or during a
rollback, is remembered and starts the next checkpoint after the current one commits or the
rollback releases. The level triggers (log, buffer, held reads) stay raised only while a
commit would help, so that they cannot start checkpoint after checkpoint while committed
writes drain.

A level trigger that holds while no checkpoint is in progress starts one in that cycle, and
``snap_req`` rises in the next cycle. A timer or software trigger is first remembered, so it
starts a checkpoint in the cycle after it arrives. For a CKPT_REQ write whose access phase
is in cycle P, ``snap_req`` therefore rises in P+3. The log trigger arrives in the cycle after the store
that makes 768 live entries is accepted, so for that store accepted in cycle t ``snap_req``
rises in t+2. The buffer trigger arrives in the cycle after the first cycle F at whose end
the buffer is full while it holds a write of an uncommitted interval, so ``snap_req`` rises
in F+2. After a commit in cycle C the controller takes no trigger before C+4, so a trigger
that holds through the commit gives ``snap_req`` in C+5.

With N = CKPT_TIMER, the timer's ``snap_req`` rises in C+N+2 after a commit in C, but never
before C+5. After a rollback release in which the main's ``halt`` falls in H it rises in
H+N+1. After a mode change whose new effective mode starts in cycle M it rises in M+N+2.
That is C+N+3 when the mode changes in the cycle after the commit (between the two lockstep
modes, and out of voting into one of them), and H+N+3 for an entry from split mode released
in H. In an entry into voting from a lockstep mode the count from the mode-change commit
runs during the wait for bus idle, and if the timer fires there, ``snap_req`` rises in the
cycle of the release. After a write that starts the count, with its access phase in P,
``snap_req`` rises in P+N+2.

After reset no checkpoint starts before the slot check has ended. A trigger that arrives
earlier, a mode change included, stays pending. Its ``snap_req`` rises in the second cycle
after the check ends, one cycle after STATUS first shows the result, and the checkpoint
takes the slot and sequence number that the check chose.

Sequence
~~~~~~~~

1. The block raises ``snap_req`` to the main, and the checker gets it STAGGER cycles later.
   The checkpoint takes the next 32-bit checkpoint sequence number in this cycle, and a
   number taken by a checkpoint that is later abandoned is not reused. The target is the
   slot that does not hold the newest checkpoint (the last commit since reset, or after
   reset the newest valid slot of the slot check).
2. At the main's ``snap_ack`` the interval closes. The target's STATUS valid bit clears
   one cycle later.
3. The main's stream is written word by word into the target slot as it is accepted. The
   checker's stream is compared two cycles later in the checkpoint slice. The self-test runs
   meanwhile (see `Self-test`_).
4. After the last word, header word 0 is written, and then header word 1, which is the
   commit.

Let L be the cycle in which the main's ``ckpt_last`` word is accepted. The commit is in
cycle L+8, after the comparator has cleared the checker's last word (driven in L+2,
flagged by L+4) and header word 0 has been written, provided the self-test has passed. If
the self-test has not finished by then, the commit waits for it. With 96 words it always
has. In the commit cycle:

- base moves to mark,
- the closed interval's writes become releasable,
- the target slot becomes the newest, with STATUS and SLOTn_SEQ updated,
- CNT_COMMIT increments, IRQ_COMMIT is raised, and the rollback repeat count clears.

A mismatch with D up to L+5 is detected before the commit and abandons the checkpoint. A
self-test miss always comes before the commit, because the commit waits for every check.
A mismatch with D at L+6 or later is detected in or after the commit cycle, and the commit
stands, because every compared cycle of the closed interval has already been cleared. A
rollback before the commit abandons the checkpoint. Every word accepted from the stream is
written into the target slot, and header word 1 is not. When the rollback starts after the
main's ``snap_ack``, the target slot counts once as torn (CNT_TORN and IRQ_TORN, reported
in S+1), whatever it holds, and its STATUS valid bit stays 0. A rollback that starts
before ``snap_ack``, or in its cycle, leaves the target slot untouched and counts nothing,
because a ``snap_ack`` in S is discarded. A checkpoint abandoned by a fatal fault or a
self-test miss in fail-silent mode counts nothing.

A mode-change checkpoint out of split mode reads the main alone. It compares nothing and
runs no self-test, because the checker is reset and restored from the main's slot
afterwards. Every mode-change checkpoint raises ``halt`` together with ``snap_req``, so
every half stops at the boundary and stays halted after the stream. The checkpoint of a
resynchronization does the same (see `Resynchronization`_).

Slot layout
~~~~~~~~~~~

Both slots share one single-port RAM of 256 words of 72 bits, {check[7:0], data[63:0]}.
Slot 0 takes addresses 0 to 127 and slot 1 addresses 128 to 255. Within a slot, state words
0 to N-1 are at offsets 0 to N-1, header word 0 is at offset 96 and header word 1 at 97. The
other offsets are unused. The testbench reaches the RAM model as ``u_slots.u_ram.mem``
below ``flm_top``.

The RAM's address and write data come from registers without reset, and only its enables
are reset. A slot write issued in cycle t reaches the RAM at the end of t+1. A reset
asserted in mid-write can therefore spoil at most the addressed word of the slot being
written and never a word of the other slot. A slot read waits for a write in flight.

.. list-table:: Header words
   :header-rows: 1
   :widths: 16 16 16 52

   * - Word
     - Bits
     - Field
     - Meaning
   * - h0 (96)
     - 63:32
     - ``seq``
     - Checkpoint sequence number.
   * -
     - 31:16
     - ``mark``
     - Undo log mark of the checkpoint.
   * -
     - 15:0
     - ``count``
     - Number of state words N.
   * - h1 (97)
     - 63:32
     - ``crc``
     - CRC-32 over the words and h0.
   * -
     - 31:0
     - ``seq``
     - Second copy of the checkpoint sequence number.

The CRC is zlib's ``crc32()``: reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF
and final XOR 0xFFFFFFFF. It runs over the byte string made of words 0 to N-1 and then h0,
each word as eight bytes in little-endian order (bits 7:0 first). In Python terms it is
``zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words + [h0]))``.

A slot is *valid* when it has no uncorrectable word, its CRC computed over the corrected
words matches h1.crc, and h0.seq equals h1.seq. Of two sequence numbers, A is newer than B
when (A - B) mod 2^32 lies in 1 to 2^31-1.

SECDED
~~~~~~

Log entries, slot words, held write beats and held write commands carry 8 check bits of
a Hsiao code: (103,95) for a log entry {seq, addr, old data}, (72,64) for a slot word and
(80,72) for a beat {strb, data} and for a command (see `Held command check`_). The
check-bit equations are the design's constant table. Verification needs only their
effect:

- any single flipped bit of a stored word, check bits included, is corrected and counted,
- any two flipped bits are detected as uncorrectable,
- words written by the block always decode without error.

The testbench flips stored bits through the RAM models' ``mem`` arrays, and in the command
words of the commit buffer as `Held command check`_ describes.

Slot check
~~~~~~~~~~

After reset the block reads slot 0 and then slot 1, each once, and checks each by the
rule of `Slot layout`_. Both header words of a slot are read first. A slot with an
uncorrectable header word, or with a word count outside 1 to 96, is invalid, and its state
words are not read. The check starts in R0 and ends within 240 cycles, and STATUS and
SLOTn_SEQ show its result from the cycle after it ends. The next checkpoint sequence number
is the newest valid slot's plus 1, and the first checkpoint goes to the other slot. With no
valid slot, the sequence restarts at 1 in slot 0. Every invalid slot counts once in
CNT_TORN and raises IRQ_TORN. A slot with at least one corrected word counts once in
CNT_CORRECTED.

The check only sets the valid flags and the sequence. It never makes a slot a restore
target. Reset leaves the block in fail-silent mode, and rollback mode can only be entered
at a committed checkpoint, so a rollback or a lockstep entry restores only a checkpoint
committed since the last reset.

Detection
---------

Compared slices
~~~~~~~~~~~~~~~

In both lockstep modes the comparator compares every bit of these checker outputs every
cycle with the main's value from STAGGER cycles earlier, whatever the valids are.

.. list-table:: Comparator slices
   :header-rows: 1
   :widths: 14 56 30

   * - Slice
     - Contents
     - Source fields
   * - AW
     - every AW field and ``aw_valid``
     - ``axi_req_t.aw``, ``aw_valid``
   * - AR
     - every AR field and ``ar_valid``
     - ``axi_req_t.ar``, ``ar_valid``
   * - W
     - data, strobes, last and ``w_valid``
     - ``axi_req_t.w``, ``w_valid``
   * - READY
     - ``b_ready``, ``r_ready``
     - ``axi_req_t``
   * - TCM
     - every field
     - ``tcm_req_t``
   * - RETIRE
     - every field
     - ``retire_t``
   * - CAN
     - TX of the four controller copies
     - ``*_can_tx_i``
   * - CKPT
     - every field
     - ``core_stat_t``

The compare has two register stages. Stage 1 registers, per group of at most 16 bits, the
OR of the XORs at the end of D. Stage 2 registers one flag per slice at the end of D+1.
Fault collection sees the flag in D+2 and registers ``err_o`` at the end of D+2, so the pin
changes in D+3. This holds in both lockstep modes, during a checkpoint and during a
self-test injection. A CAN channel is masked out of the CAN slice from the cycle after its
guardian saw a disagreement until the channel is re-armed. The CAN slice is compared from
R0 on (see `Reset of the block`_) and through every ``reset`` and ``restart`` of the
controller copies, which keep their TX recessive in reset (see `Ports`_).

In voting the comparator compares three pairs in every slice, each through a tree of its
own with the same two stages: main and checker (``PAIR_MAIN_CHK``), main and third
(``PAIR_MAIN_THD``) and checker and third (``PAIR_CHK_THD``). The third half's output of
cycle D is compared with the main's of D-2 and with the checker's of D, so every pair's flag
of a divergence in D is registered at the end of D+1 and ``err_o`` changes in D+3. The
lockstep modes use the main-checker tree alone, and a tree that is not in use is cleared and
holds 0. The CAN mask of a channel applies in every tree.

A detected mismatch is one *event*. Further differences belong to that event until the
comparator is re-armed by the rollback. In voting an outvote is an event too, after which
only the remaining pair is compared (see `Outvote`_). In split mode the comparator is off.

Fault classes
~~~~~~~~~~~~~

.. list-table:: Faults and reactions
   :header-rows: 1
   :widths: 34 14 52

   * - Fault
     - Class
     - Reaction
   * - Mismatch in rollback mode, outside a rollback
     - recoverable
     - Rollback, FTTI timer started, recoverable pattern on ``err_o``, CNT_MISMATCH,
       CNT_ROLLBACK, IRQ_RECOVERABLE.
   * - Guardian disagreement in rollback mode
     - recoverable
     - The same event as the CAN slice mismatch of that cycle, plus the guardian's flag
       and IRQ_CAN.
   * - Outvote in voting (see `Odd-half decision`_)
     - recoverable
     - The odd half leaves every compare, resynchronization, FTTI timer started,
       recoverable pattern on ``err_o``, CNT_MISMATCH, CNT_VOTED, IRQ_VOTED, VOTE_STATUS.
   * - Any other mismatch, guardian disagreement or self-test miss in voting
     - recoverable
     - As in rollback mode. The rollback restores all three halves.
   * - Mismatch from the re-arm of a resynchronization's restore up to its release
     - fatal
     - CAUSE_RB_MISMATCH.
   * - Resynchronization not released within FTTI cycles of the outvote
     - fatal
     - CAUSE_FTTI.
   * - Mismatch in fail-silent mode
     - fatal
     - CAUSE_MISMATCH.
   * - Guardian disagreement in fail-silent mode
     - fatal
     - CAUSE_CAN_FAILSILENT, the guardian's flag and IRQ_CAN.
   * - Mismatch after the rollback re-armed the comparator
     - fatal
     - CAUSE_RB_MISMATCH.
   * - Uncorrectable or out-of-sequence log entry
     - fatal
     - CAUSE_LOG_UE.
   * - Committed slot fails its check at a rollback or lockstep entry
     - fatal
     - CAUSE_NO_SLOT.
   * - Rollback not released within FTTI cycles of its start
     - fatal
     - CAUSE_FTTI.
   * - Self-test miss in rollback mode, first of its slice or channel
     - recoverable
     - Rollback, FTTI timer started, recoverable pattern on ``err_o``, CNT_ROLLBACK,
       IRQ_RECOVERABLE. The next self-test repeats the bit (see `Misses`_).
   * - Self-test miss in fail-silent mode, or second miss in a row of one bit in
       rollback mode
     - fatal
     - CAUSE_SELFTEST, the checkpoint does not commit.
   * - Second disagreement on one CAN channel within FTTI cycles of the first
     - fatal
     - CAUSE_CAN_REPEAT.
   * - Rollback count to one checkpoint reaches RB_LIMIT
     - fatal
     - CAUSE_RB_REPEAT.
   * - Uncorrectable held write beat or command
     - fatal
     - CAUSE_CB_UE. The write and every later one never leave (see `Held beat check`_
       and `Held command check`_).
   * - Re-run side-effecting read whose AR fields differ from the read record
     - fatal
     - CAUSE_SE_REPLAY. The read is never accepted or issued (see `Side-effecting
       reads`_).
   * - Corrected log entry, slot, held write beat or held write command, torn slot, error
       B on a released write, refused register write
     - informational
     - Counter and interrupt only.

A fatal fault, in the cycle after fault collection sees it:

- asserts ``halt``, and every half reset one cycle later, until ``rst_ni``,
- drops every write not yet released and discards every response (see
  `The system master at a rollback or fatal fault`_),
- stops the tap from accepting requests (stores already accepted finish),
- silences the guardians (see `CAN guardian`_),
- starts the fatal pattern on ``err_o`` and raises ``rst_req_o`` until ``rst_ni``,
- latches FAULT_CAUSE and raises IRQ_FATAL.

After the first fatal fault no further fault events are taken. When several fatal causes
arise in the same cycle, FAULT_CAUSE holds the first of this list that applies:

1. CAUSE_CAN_FAILSILENT,
2. CAUSE_MISMATCH,
3. CAUSE_RB_MISMATCH,
4. CAUSE_LOG_UE,
5. CAUSE_NO_SLOT,
6. CAUSE_FTTI,
7. CAUSE_SELFTEST,
8. CAUSE_CAN_REPEAT,
9. CAUSE_RB_REPEAT,
10. CAUSE_CB_UE,
11. CAUSE_SE_REPLAY.

A guardian disagreement in cycle D is seen by fault collection in D+2, the same cycle as
the CAN slice flag of that disagreement, so its ``err_o`` edge is in D+3. In fail-silent
mode the two come together and the cause is CAUSE_CAN_FAILSILENT.

Error pin
~~~~~~~~~

``err_o`` is 0 with no fault. A fault event that fault collection sees in cycle E (E = D+2
for a mismatch) inverts ``err_o`` in E+1 and starts a pattern there:

- recoverable: ``err_o`` inverts every 8 cycles (E+1, E+9, E+17, and so on), period 16,
- fatal: ``err_o`` inverts every 2 cycles (E+1, E+3, E+5, and so on), period 4, until reset.

Every new event, an escalation included, inverts the pin in its own E+1 and restarts the
pattern there, so each event shows an edge at its exact latency. Two events in one cycle
make one edge, with the pattern of the more severe. ``err_o`` is the pin register itself,
so the latency stays exactly D+3. The recoverable pattern ends after the release of the
rollback, or in voting of the resynchronization of an outvote. Let H be the cycle in which
the main's ``halt`` falls there. ``err_o`` can still invert in H+1. From H+2, and once at
least 16 cycles have passed since the last pattern start, the pattern stops at its next
inversion to 0, or at once if ``err_o`` is 0, and ``err_o`` stays 0.

Reset request and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_req_o`` is 1 from E+1 of the first fatal event until ``rst_ni``.

``irq_o`` is a register loaded every cycle with the OR of IRQ_STATUS AND IRQ_ENABLE, so it
follows the two registers one cycle late. An event in cycle E sets its IRQ_STATUS bit in
E+1, where a read whose setup phase is in E+1 or later returns it as 1, and ``irq_o`` is 1
from E+2 when the bit is enabled. A W1C write or an IRQ_ENABLE write whose access phase is
in cycle C changes the registers in C+1 and ``irq_o`` in C+2.

.. list-table:: Interrupt status bits
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Name
     - Set by
   * - 0
     - IRQ_RECOVERABLE
     - a rollback start
   * - 1
     - IRQ_FATAL
     - the first fatal fault
   * - 2
     - IRQ_RB_DONE
     - a rollback release, the release of a lockstep or voting entry, or the release of a
       resynchronization
   * - 3
     - IRQ_CORRECTED
     - every corrected log entry, slot check with a corrected word, corrected held beat or
       corrected held command
   * - 4
     - IRQ_TORN
     - every CNT_TORN increment
   * - 5
     - IRQ_BUS_ERR
     - a B response other than OKAY to a released write
   * - 6
     - IRQ_LOCKED_WR
     - a refused configuration write or a refused KEY write
   * - 7
     - IRQ_CAN
     - a guardian disagreement in any lockstep mode
   * - 8
     - IRQ_MODE_DONE
     - a change of the effective mode
   * - 9
     - IRQ_COMMIT
     - every commit
   * - 10
     - IRQ_VOTED
     - an outvote

FTTI timer
~~~~~~~~~~

The timer starts at the rollback start and stops at its release. If it counts FTTI cycles
first, the fault is fatal (CAUSE_FTTI). Fault collection sees it in cycle S+FTTI, where S
is the rollback start (see `Rollback`_), so ``err_o`` shows it in D+3+FTTI. The same FTTI
bounds a repeat on one CAN channel. A second disagreement whose D is less than FTTI cycles
after the first one's D is fatal.

In voting the timer also starts at an outvote, in its cycle E, and stops at the release of
the resynchronization, so an overrun is seen in E+FTTI. A rollback that starts during an
outvote restarts the timer in its S (see `Faults during an outvote`_).

Rollback
--------

Rollback mode turns a recoverable fault into a rollback. Let S be the cycle in which fault
collection sees the fault (S = D+2 for a mismatch, and T+2 for a self-test miss of an
injection in cycle T). The sequence is:

.. list-table:: Rollback sequence
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Action
   * - S
     - The rollback starts. A checkpoint in progress is abandoned. The tap and the commit
       buffer accept nothing from the halves. Writes of uncommitted intervals are dropped.
       A handshake of the main in S is discarded. Nothing new is loaded into the R or B
       register. A B or R shown to the main in S stays shown until its handshake or the
       end of S+7 (see `Reads after a rollback`_).
   * - S+1
     - ``err_o`` inverts (D+3). ``main_irq_o`` is 0 if the rollback found a living read
       record, and follows ``irq_i`` again otherwise (see `Side-effecting reads`_).
   * - S+8
     - ``main_rst_no`` and ``chk_rst_no`` are asserted together, ``halt`` = 1 to both.
   * - after S+8
     - The tap finishes the stores it had accepted. The comparator is re-armed, at the
       latest when ``main_rst_no`` rises. The log is replayed newest first at one entry per
       cycle down to base, the mark of the committed checkpoint. The halves leave reset,
       main first and checker STAGGER cycles later, with ``halt`` = 1. The replay starts
       only once no accepted store is left in the tap, because the log RAM has a single
       port and the last append must land before the first replay read.
   * - from S, during the replay
     - The committed slot is read once (see `Restored slot`_). Its words are streamed into
       the main through the restore port, and into the checker STAGGER cycles later.
   * - release
     - When the replay and the restore are done, ``halt`` falls for the main, and for the
       checker STAGGER cycles later. next is set to base. IRQ_RB_DONE is raised and the
       FTTI timer stops.

In voting a rollback runs the same way for all three halves. ``thd_rst_no`` is asserted
with the other two half resets in S+8 and released with ``chk_rst_no``, the third half takes
the checker's restore stream, and the comparator is re-armed with all three pairs. A rollback
ends an outvote and cancels a pending resynchronization.

The budget is measured from ``err_o``'s first edge (D+3) to the cycle in which the main's
``halt`` falls. It is at most 1,300 cycles with 1,024 live entries and 96 words.

.. list-table:: Rollback budget, full log and 96 words
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles
   * - Detection to half resets, tap drained
     - at most 32 (8 to the resets)
   * - Replay of 1,024 entries with pipeline fill
     - about 1,030
   * - One read pass of the committed slot, with its check and the restore
     - about 110, hidden under the replay
   * - Release
     - a few
   * - Total, ``err_o`` edge to main release
     - about 1,045, limit 1,300

Restored slot
~~~~~~~~~~~~~

A rollback restores the checkpoint of the last commit since reset. The block keeps its slot,
sequence number and mark in registers from the commit cycle on, and the headers in the RAM
are checked but never used to choose the slot. Choosing by header could restore an older
checkpoint whose interval's writes have already been released, for example when an upset
header makes the newest slot look invalid, or when a slot holds a header from before a
reset. The replay runs down to base, which is the committed mark.

The committed slot is read once: header word 0, header word 1 and then state words 0 to
N-1, which are skipped as in the slot check after reset when a header word is
uncorrectable or the count is outside 1 to 96. The read starts in S+1, later only while a
slot write is in flight, and takes about 110 cycles with 96 words. Its words go to the
restore port as they are read and corrected. The slot passes its check when it is valid by
the rule of `Slot layout`_ and both sequence copies equal the committed sequence number.
The last word is presented only once the check has passed. A slot with at least one corrected word counts once in CNT_CORRECTED.

A slot that fails its check, through an uncorrectable word, a CRC mismatch or a sequence
number that differs from the committed one, makes the rollback fatal (CAUSE_NO_SLOT) in the
cycle after the check ends. The slot is reported torn in that cycle, the last word is
never presented and the halves are not released. The other slot is never used, because
its interval's writes were released at the commit that followed it and must not leave
twice. A single upset in a committed slot is corrected, so this takes two upsets in one
word.

A lockstep entry from split mode restores the committed slot of its mode-change
checkpoint by the same read pass and the same check.

Second fault and repeats
~~~~~~~~~~~~~~~~~~~~~~~~

- A divergence with D before the re-arm belongs to the first event. The re-arm comes no
  earlier than S+10, because the halves are in reset from S+8 and the delayed main side
  shows reset values from S+10, and no later than the rise of ``main_rst_no``.
- From the re-arm on, a mismatch is fatal (CAUSE_RB_MISMATCH), with ``err_o`` inverting
  at its own D+3. This holds up to and including the release cycle H. A mismatch that fault
  collection sees in H+1 or later starts a new event in the effective mode.
- A guardian disagreement during the rollback is a CAN slice mismatch and is handled by the
  same rules.
- Released rollbacks that restored the same checkpoint are counted, and the count clears
  when a checkpoint commits. A recoverable fault that comes when the count has reached
  RB_LIMIT starts a rollback that escalates at once (CAUSE_RB_REPEAT). The escalation is
  seen in S+1, so ``err_o`` shows the recoverable edge in D+3 and the fatal edge in D+4.
  With the reset value 3, three rollbacks to one checkpoint complete and the fourth fault
  is fatal. RB_LIMIT = 0 turns the limit off.
- A mode request during a rollback stays pending and is served by a checkpoint after the
  release (see `Changes after a rollback`_).

After the release the main continues from the restored state. The TCM equals its content
at the restored snapshot bit for bit, and both halves hold the restored architectural
state. Writes of the restored interval and later were dropped and will be issued again by
the re-executed program. CAN frames sent during the rolled-back interval are not recalled,
because the CAN controller copies are not rolled back.

Modes
-----

.. list-table:: Modes
   :header-rows: 1
   :widths: 20 10 70

   * - Mode
     - MODE
     - Behaviour
   * - Fail-silent lockstep
     - 0
     - Reset mode. Compare, log, checkpoints and self-test on. A mismatch is fatal. Writes
       leave once compared.
   * - Lockstep with rollback
     - 1
     - Compare, log, checkpoints and self-test on. A mismatch starts a rollback. Writes
       leave once committed. Side-effecting windows active.
   * - Split
     - 2
     - The halves run independently on their own ports. Comparator, log, checkpoints,
       self-test and guardian compares off. The guardians pass the main copies' TX.
   * - Voting
     - 3
     - As lockstep with rollback, with the third half compared against both others. An odd
       checker or third half is outvoted and resynchronized (see `Voting`_).

Writing MODE sets the requested mode. A MODE write whose access phase is in cycle A and
which starts or queues a change shows as pending (MODE bit 4, STATUS bit 7) from A+2, so a
read whose setup phase is in A+2 or later returns the bit as 1. Whenever the requested
mode differs from the effective mode and no change is in progress, the block starts a
change to the requested mode. A change runs to the target it started with. A later MODE
write only updates the request, which may start another change afterwards. Writing the
effective mode while no change is in progress does nothing. Every change takes effect at a committed mode-change
checkpoint with both halves halted. Between the two lockstep modes the effective mode
changes in the cycle after the commit, so a mismatch detected in the commit cycle is
handled in the old mode. A change from a lockstep mode to split and a change out of voting
switch in the cycle after the commit too. An entry from split into lockstep and an entry
into voting switch later, in the cycle after the release that follows their restore, as the
table and `Entry and exit`_ give. A change waits before its checkpoint while a rollback is
under way, and a change to fail-silent or split also while the mask of a read record is on
(see `Changes after a rollback`_).

.. list-table:: Mode changes
   :header-rows: 1
   :widths: 28 72

   * - Change
     - Sequence
   * - Fail-silent to rollback, rollback to fail-silent
     - Mode-change checkpoint with compare and self-test, halves halted. Effective mode
       changes after the commit, then ``halt`` falls. A mismatch or self-test miss before
       the commit is handled in the old mode (fatal, or a rollback with the change still
       pending). Rollback to fail-silent first waits for the answer of a read record that a
       rollback left pending (see `Changes after a rollback`_).
   * - Lockstep to split
     - Mode-change checkpoint with compare and self-test, halves halted. After the commit
       the mode becomes split, the checker's ports switch to its own AXI4 master and TCM
       macro, and ``halt`` falls. The closed interval's writes still leave, ahead of every
       split write. The halves continue from the same state. From rollback mode the change
       first waits for a pending read record as rollback to fail-silent does.
   * - Split to lockstep
     - Main-only mode-change checkpoint, halves halted. After the commit the block waits
       until every CAN channel is idle (11 recessive bits), for at most ENTRY_TIMEOUT
       cycles. Then it asserts both half resets, pulses ``reset`` on every channel of both
       CAN copies (the checker STAGGER cycles later), clears the comparator pipeline and
       the guardians' compare and flag state, sets base and next of the log to the
       checkpoint's mark, restores both halves from the committed slot, and releases them.
       The comparator is re-armed by the restore as by a rollback (see `Second fault and
       repeats`_), and a mismatch from the re-arm up to the release is fatal
       (CAUSE_MISMATCH). The effective mode changes in the cycle after the release.
   * - Into voting, from any mode
     - See `Entry and exit`_.
   * - Out of voting, to any mode
     - See `Entry and exit`_.

On ENTRY_TIMEOUT expiry lockstep is entered anyway, and every channel that is not idle
enters Held (recessive until bus idle, then Armed without a restart). While the block waits,
the guardians stay in Split, so a frame on the bus finishes undisturbed.

A mode change in fatal state never happens. A mismatch while the halves are halted for a
mode change is handled in the effective mode.

The commit buffer accepts nothing on the main's port from the cycle after the main's
``snap_ack`` of the mode-change checkpoint up to and including the cycle after the release
(see `Handshakes at the main's port`_). A write or read that waits at that boundary is
accepted in the new mode, after the mode-change checkpoint, so a rollback to that
checkpoint or the restore of a lockstep entry issues it only once.

Changes after a rollback
~~~~~~~~~~~~~~~~~~~~~~~~

A change in progress waits before it requests its mode-change checkpoint:

- in every cycle in which a rollback is under way, from S+1 up to H-1, where S is the
  rollback start and H the cycle in which the main's ``halt`` falls at its release,
- and, for a change to fail-silent or split mode, in every cycle in which the mask of a
  read record is on, from S+1 up to and including h, the cycle of the main's R handshake
  that takes the answer of the re-run read from the record (see `Side-effecting reads`_).

After the release the halves run during the wait, and other checkpoints are taken as usual.
The change is in progress throughout: MODE bit 4 and STATUS bit 7 read 1 from A+2, where A
is the access phase of the MODE write (see `Modes`_), through the whole wait. The wait has
no limit of its own.

Let W be the last cycle in which the change waits. It requests its checkpoint as a level
trigger (see `Triggers`_) in cycle Q, the later of W+2 and A+2, and in A+2 if it does not
wait. If no checkpoint is in progress in Q, it starts one in Q, so ``snap_req`` and
``halt`` rise in Q+1, or in C+5 when a commit came in cycle C at Q-3 or later. A checkpoint
that is in progress in Q commits first, and ``snap_req`` rises in the fifth cycle after that
commit. With no checkpoint in progress:

- A change requested during a rollback that leaves no record pending, and a change between
  rollback mode and voting requested during any rollback, requests its checkpoint in H+1,
  and ``snap_req`` and ``halt`` rise in H+2.
- A change to fail-silent or split requested during a rollback that leaves a record pending
  requests its checkpoint in h+2, and ``snap_req`` and ``halt`` rise in h+3. Its commit
  frees the record.
- A MODE write to fail-silent or split whose access phase A comes after the release while
  the mask is on requests the checkpoint in the later of A+2 and h+2, and ``snap_req`` and
  ``halt`` rise in the later of A+3 and h+3. A MODE write that finds nothing to wait for
  requests it in A+2, and ``snap_req`` and ``halt`` rise in A+3.

During the wait:

- A rollback keeps the change waiting through it. If it finds the record living, the record
  is pending again, the mask stays on, and h is the handshake of the answer to the new
  re-run read. If it finds none, because a checkpoint whose ``snap_ack`` followed the re-run
  read's acceptance has committed, the mask ends in S+1, and the change requests its
  checkpoint in H+1 of that rollback. A rollback that abandons the change's checkpoint
  before its commit makes the change wait again by the same rules.
- An outvote seen in E turns the change into a resynchronization, whose ``snap_req`` and
  ``halt`` rise in E+4, or in E+3 when h = E (see `Resynchronization`_). The change stays pending, queued behind
  it, and starts again after the resynchronization's release, waiting while the mask is on.
  What that restore does to the record is given under `Side-effecting reads`_.
- A MODE write neither ends the wait nor changes its target. The waiting change runs to its
  target when the wait ends, and the written mode is served afterwards as a new change from
  the new effective mode. A write of 3 while a change from rollback mode to fail-silent
  waits therefore gives that change and then an entry into voting from fail-silent.

Voting
------

In voting the third half runs beside the checker on the checker's inputs, and the comparator
compares all three halves. Everything else works as in lockstep with rollback: the log, the
checkpoints and their self-test, the commit buffer, which releases writes at commits, the
side-effecting windows and the rollback. A fault of the checker or the third half is
outvoted and repaired by a resynchronization at a checkpoint, without a rollback. A fault of
the main half still rolls back, because the main drives the TCM and the system before any
compare, and its read addresses choose the data that all three halves receive.

Odd-half decision
~~~~~~~~~~~~~~~~~

Fault collection sees each pair's stage-2 flags in E = D+2, with the self-test injection
masked out as in `Self-test`_. It first combines the flags of each pair over every slice but
CAN, so a decision never rests on a single slice, and then decides on the three combined
flags:

.. list-table:: Odd-half decision on the combined pair flags seen in E
   :header-rows: 1
   :widths: 16 16 16 52

   * - Main-checker
     - Main-third
     - Checker-third
     - Decision
   * - 1
     - 0
     - 1
     - The checker is odd and is outvoted.
   * - 0
     - 1
     - 1
     - The third half is odd and is outvoted.
   * - 1
     - 1
     - 0
     - Fault of the main: mismatch of rollback mode.
   * - one of the three set alone
     - 
     - 
     - Mismatch of rollback mode.
   * - 1
     - 1
     - 1
     - Mismatch of rollback mode.
   * - 0
     - 0
     - 0
     - No comparator event.

A half is odd only when both of its pairs are set and the third pair is clear. Any other set
of flags is a mismatch of rollback mode, so a compare tree that has failed silently can never
turn a fault of the main into an outvote. A CAN slice flag of any pair, a guardian
disagreement and a self-test miss are mismatches of rollback mode too, and when one of them
is seen in the same cycle as an outvote pattern, the rollback is taken and there is no
outvote. While a half is out, only the pair of the other two is compared, and any flag of it
is a mismatch of rollback mode.

``err_o`` is loaded at the end of E from any flag, as in the lockstep modes, so the pin edge
stays at D+3 and does not wait for the decision. The decision is taken in E from the same
registered flags and acts from E+1. A mismatch of rollback mode starts its rollback in S = E,
as in rollback mode, with the same cycle table (see `Rollback`_).

Outvote
~~~~~~~

An outvote seen in cycle E has these effects:

- From E+1 fault collection ignores every flag of the odd half's two pairs, and the
  comparator clears those two trees. The main and the remaining half go on in lockstep.
- ``err_o`` inverts in E+1 (D+3) and runs the recoverable pattern. The pattern ends as after
  a rollback, with the release of the resynchronization in place of the rollback's release.
- CNT_MISMATCH and CNT_VOTED count the event, IRQ_VOTED is set in E+1, and VOTE_STATUS shows
  the odd half and bits 2 and 3 from E+1 (see `Registers`_). CNT_ROLLBACK and
  IRQ_RECOVERABLE do not count it.
- The FTTI timer starts in E and stops at the release of the resynchronization.
- The resynchronization is requested. No log entry is replayed and no write is dropped,
  because every output of the main was compared against the remaining half.
- A side-effecting read is not dropped. It goes to the system in the same cycle as it would
  without the outvote, because the main's request was cleared by the remaining half. Only a
  mismatch of rollback mode drops one.
- The odd half runs on, out of every compare, until the resynchronization resets it, and
  the self-test skips its trees (see `Self-test`_).
- The CAN controller copies are not outvoted. Every guardian goes on comparing all three
  copies (see `Guardians in voting`_).

Resynchronization
~~~~~~~~~~~~~~~~~

The resynchronization is a checkpoint taken at once with every half halted after its
snapshot, as at a mode change, followed by a restore of all three halves from that
checkpoint. It is requested from E+1 as a level trigger. If no checkpoint is in progress it
starts one in E+1, so ``snap_req`` and ``halt`` rise in E+2, or in C+5 when a commit came in
cycle C at E-2 or later. When the outvote meets a change that waits for the mask of a read
record (see `Changes after a rollback`_), the resynchronization takes the change's place and
starts its checkpoint in E+3, so ``snap_req`` and ``halt`` rise in E+4, or in C+5 when a
commit came in cycle C at E or later. If that wait ends in E itself (h = E), the checkpoint
starts in E+2, and they rise in E+3, or in C+5 for a commit at E-1 or later. A checkpoint that is in progress at the outvote
finishes without the odd half and commits, and the resynchronization's ``snap_req`` rises in
the fifth cycle after that commit.

.. list-table:: Resynchronization, outvote in E, no checkpoint in progress, no change waiting
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Action
   * - E+1
     - The odd half is out of every compare. The resynchronization is requested.
   * - E+2
     - ``snap_req`` and ``halt`` rise to the main, and STAGGER cycles later to the checker
       and the third half.
   * - A
     - The main's ``snap_ack``. Every half stays halted after its snapshot.
   * - A+1 to L
     - The main's stream is written into the slot and the remaining half's stream is
       compared. The self-test runs without the odd half's trees.
   * - C = L+8
     - The commit, as for any checkpoint. base moves to mark, the closed interval's writes
       become releasable, CNT_COMMIT counts and IRQ_COMMIT is raised.
   * - C+2 to C+4
     - ``main_rst_no``, ``chk_rst_no`` and ``thd_rst_no`` are asserted together, and the
       committed slot is read once and streamed into the halves, as for a lockstep entry
       (see `Restored slot`_).
   * - after the resets
     - The comparator is re-armed with all three pairs once the halves have held reset long
       enough, at the latest when ``main_rst_no`` rises. The halves leave reset with
       ``halt`` = 1, main first, checker and third half STAGGER cycles later.
   * - release
     - ``halt`` falls for the main, and STAGGER cycles later for the checker and the third
       half. The odd half has rejoined. VOTE_STATUS bits 2 and 3 clear in the next cycle,
       IRQ_RB_DONE is raised and the FTTI timer stops.

The half resets of a resynchronization, and of an entry into voting, wait until every read
that the main has open on the system port is answered, so that no late response reaches a
restored main. The cycles C+2 to C+4 above hold when no read is open, and every cycle of that
wait adds one cycle to the bound below. A checkpoint trigger that comes while the halves are
held stays pending and can raise ``snap_req`` in the cycle of the release.

The live log is empty at the commit, because every half halted at the snapshot, so nothing
is replayed, and the commit buffer drops nothing. The main's port is closed from the cycle
after ``snap_ack`` up to and including the cycle after the release, as at a mode change. The
CAN controller copies are not reset. The restored slot is checked as at a rollback, and a
slot that fails the check is fatal (CAUSE_NO_SLOT).

The bound of a resynchronization runs from the outvote E to the release of the main. It is
at most 400 cycles with 96 state words, and it counts halves that acknowledge a snapshot in
the cycle after ``snap_req`` rises, present a stream word in every cycle from the cycle after
``snap_ack`` and take a restore word in every cycle. Every cycle that a half waits beyond that
adds one cycle to the bound.

.. list-table:: Resynchronization budget, 96 words
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles
   * - Outvote to ``snap_req``
     - 2 (4 when a change waits for a read record), or up to 5 after a commit
   * - ``snap_req`` to the main's ``snap_ack``
     - 1
   * - Stream of 96 words
     - 96
   * - Last word to commit
     - 8
   * - Commit to release: half resets, one read pass of the slot with its check, restore of
       96 words
     - about 115
   * - Total with no checkpoint in progress
     - about 225
   * - A checkpoint in progress that finishes first (its ``snap_ack``, 96 words, commit and
       5 cycles to the next ``snap_req``)
     - up to 108 more
   * - Total, outvote to main release
     - about 333, limit 400

FTTI must be at least 400 cycles in voting, which is the smallest value that covers the
bound. With a smaller FTTI a resynchronization that meets its bound can end in CAUSE_FTTI.
The reset value of FTTI covers it.

Faults during an outvote
~~~~~~~~~~~~~~~~~~~~~~~~

- A mismatch of rollback mode before the resynchronization has committed (a flag of the
  remaining pair, a CAN slice flag, a guardian disagreement or a self-test miss) starts a
  rollback to the last committed checkpoint. The resynchronization checkpoint, if it has
  started, is abandoned like any other. The rollback restores all three halves and re-arms
  all three pairs, which ends the outvote and cancels the resynchronization. VOTE_STATUS
  bits 2 and 3 clear in S+1, and the odd half is compared again from the rollback's re-arm.
  The FTTI timer restarts in S. From the rollback's re-arm up to its release every mismatch
  is fatal (CAUSE_RB_MISMATCH), as in rollback mode.
- A mismatch of rollback mode seen in the commit cycle C of the resynchronization starts a
  rollback, which restores the checkpoint just committed. The restore of the
  resynchronization is not started.
- From C+1 up to the re-arm of the resynchronization's restore, differences belong to the
  resynchronization, because the halves are halted and then reset. From the re-arm up to the
  release every mismatch is fatal (CAUSE_RB_MISMATCH).
- A resynchronization that has not released the main within FTTI cycles of the outvote is
  fatal (CAUSE_FTTI).
- A mode request waits until the resynchronization has released the halves. A mode-change
  checkpoint in progress at the outvote commits as an ordinary checkpoint, and the change
  stays pending.

Entry and exit
~~~~~~~~~~~~~~

An entry into voting, from any mode, runs as follows:

1. A mode-change checkpoint with every half halted. From split it is main-only, from a
   lockstep mode it has the compare and self-test of that mode.
2. After the commit the block waits until every CAN channel is idle, for at most
   ENTRY_TIMEOUT cycles, with the halves halted. The guardians keep the state of the old
   mode meanwhile, so a frame on the bus finishes undisturbed.
3. At that idle the block pulses ``reset`` on every channel of every copy (the checker and
   third copies STAGGER cycles later), asserts the main and checker half resets (the third
   is in reset already), clears the comparator pipeline and the guardians' compare and flag
   state, and sets base and next of the log to the checkpoint's mark.
4. The half resets are released, the main first and the checker and third half STAGGER
   cycles later, so ``thd_rst_no`` rises with ``chk_rst_no``. The halves leave reset halted,
   and all three are restored from the committed slot. The comparator is re-armed with all
   three pairs as at a rollback, and a mismatch from the re-arm up to the release is fatal
   (CAUSE_MISMATCH).
5. ``halt`` falls for the main, and STAGGER cycles later for the checker and the third half.
   The effective mode becomes voting in the cycle after this release, and IRQ_MODE_DONE and
   IRQ_RB_DONE are raised.

An entry from rollback mode does not wait for a read record that a rollback left pending.
Its checkpoint follows the release as `Changes after a rollback`_ gives, and its restore
leaves the record as it is: a record that is still pending at the entry's ``snap_ack`` stays
pending through the entry, the mask stays on, and the re-run read is answered from the
record in voting (see `Side-effecting reads`_).

The reset of the copies clears their configuration and every frame that they had queued
but not started, so software configures them again after the entry. On ENTRY_TIMEOUT expiry
the entry goes ahead, and every channel that is not idle enters Held as at an entry from
split.

An exit from voting keeps the main and checker copies, which were compared all along, so a
frame on the bus finishes. Its mode-change checkpoint runs in voting, with every half halted.
To a lockstep mode, the effective mode changes in the cycle after the commit, and then
``halt`` falls for the main and the checker. To split, the mode becomes split after the
commit and ``halt`` falls, as from any lockstep mode, and the closed interval's writes still
leave, ahead of every split write. In both cases ``thd_rst_no`` falls in the first cycle
of the new effective mode and stays low, and from that cycle the guardians compare two
copies.

An exit to fail-silent or split waits before its checkpoint while the mask of a read record
that a rollback in voting left pending is on, until the main has taken the answer of the
re-run read, and its commit frees the record. An exit to rollback mode does not wait and
keeps the record. An outvote during the wait turns the exit into a resynchronization, and
the exit waits again after its release. The cycles are given under
`Changes after a rollback`_.

CAN guardian
------------

Each channel sits between the controller copies and the transceiver. It delays the main
copy's TX by STAGGER flops and compares it with the checker copy's TX every clock, and in
voting also with the third copy's (see `Guardians in voting`_).

Bit timing
~~~~~~~~~~

Each channel has two parameter sets, the nominal set from CAN_BTc and the data set from
CAN_DBTc (see `Data phase`_). In either set a time quantum is BRP+1 clocks, and a bit is
1 + (PROP+1) + (PHASE1+1) + (PHASE2+1) quanta with the sample point at the last clock of
phase segment 1. The timing follows the controller copies as they transmit, as seen at
``can_txd_o``. It receives ``can_rxd_i`` after the two-flop synchronizer and STAGGER more
cycles, which is the RX that the checker copy sees, and we call this the *delayed RX*. The
channel's *bit boundary* is the first clock of a synchronization segment in this timing.

A write to CAN_BTc or CAN_DBTc takes effect in the cycle after its access phase, also
within a frame. BRP and SJW of the written set apply from that cycle. PROP, PHASE1 and
PHASE2 are taken at every bit start of that set, and PHASE2 also at a switch into it, so a
bit that has started keeps its segments. Software changes the timing of a channel only
while its bus is idle and its controller copies are stopped.

The channel counts consecutive recessive bits on the delayed RX at the sample points of
nominal bits. A dominant sample and a recessive-to-dominant edge of the delayed RX clear the
count, and so do the hard synchronization on the channel's own start of frame, the start of
the channel's own error flag and the switch to the data set. Sample points of data bits do
not advance it. The channel is *between frames* once the count has reached 10. The bus is
*idle* from the cycle after the sample point at which the count reaches 11, and stays idle
until the count is cleared. Because the RX is delayed, idle is seen STAGGER cycles later
than a count on the synchronized ``can_rxd_i`` would give. The bit timing and the idle
tracking run from reset and through every mode change.

An *own frame* starts when the channel hard-synchronizes on the copies' start of frame, or
at the first agreed edge of the copies (defined below) in the arbitration field of a frame
that the channel took from the delayed RX. The second case is a frame that the copies join
without sending a start of frame, as ISO 11898-1 has a node with a pending frame do when it
takes a dominant third bit of intermission as a start of frame. That edge is itself an
agreed edge of the own frame. The copies join a frame only while the channel is Split or
Armed. In any other state ``can_txd_o`` is recessive and the frame on the bus is that of
the other node, so the channel times and tracks it as a received frame. An own frame ends
when the channel is between frames again, which is also the case at bus idle, or at a lost
arbitration, so the error frames that follow an own frame are part of it and a frame of
another node that starts in the third bit of intermission is not. Synchronization follows
ISO 11898-1 with these rules:

- While the channel is between frames, the delayed main TX turning dominant in Split or
  Armed hard-synchronizes the timing and starts an own frame, so the first dominant clock
  on ``can_txd_o`` is the first clock of a bit. The start of the channel's own error flag
  while the bus is idle also ends bus idle. An error flag already starts on a bit boundary,
  so for a flag this only ends bus idle. The echo of the channel's own dominant
  ``can_txd_o`` on the delayed RX therefore never hard-synchronizes the timing.
- While the channel is between frames, a recessive-to-dominant edge on the delayed RX that
  comes before the copies' own start of frame hard-synchronizes the timing, and the bit
  starts in the next clock. This is a start of frame also in the third bit of intermission,
  after ten recessive bits.
- During an own frame, error flags included, every *agreed edge* restarts the timing: a
  cycle in which the delayed main TX and ``chk_can_tx_i`` both change to the same value,
  rising or falling, is the first clock of a bit. In Split the delayed main TX changing
  alone is an agreed edge. An edge of one copy alone is a disagreement and never moves the
  timing. Agreed edges move the timing only while the channel is Split, Armed or Blocked.
  From the channel's own flag on the copies may go on sending, and their edges do not
  stretch the flag, which lasts exactly six nominal bits, the delimiter, which lasts eight,
  or the bits counted in Held.
- Outside an own frame, and in the nominal phase of an own frame, a recessive-to-dominant
  edge of the delayed RX resynchronizes the timing by the rule below. In an own frame this
  is what a transmitting controller does, and the channel makes it on the RX that the
  checker copy sees, so it moves the timing on the same edge and by the same amount as the
  copies.

The copies lose arbitration at the sample point of a bit of the arbitration field (the
identifier, the SRR and IDE bits of the extended format and the RTR or RRS bit, stuff bits
excluded) at which the delayed main TX is recessive and the delayed RX is dominant. The own
frame ends at that sample point, and the rest of the frame is timed and tracked as a
received frame.

A recessive-to-dominant edge of the delayed RX in cycle c (recessive in c-1, dominant in c)
is the *synchronization edge* of its bit when all of these hold:

- the channel is not between frames, where the edge hard-synchronizes instead,
- the delayed RX was recessive at the last sample point,
- no hard synchronization and no other synchronization edge has come since the last sample
  point,
- cycle c holds no agreed edge, which takes its place,
- in an own frame, the channel is Split, Armed or Blocked and the nominal set is in use,
  outside the span from the switch to the data set up to the end of the CRC delimiter.

Let q be the quantum of the bit in progress in which cycle c falls, counted from 0 at the
synchronization segment, SP the quantum that ends at the sample point (PROP+PHASE1+2), and
Q the number of quanta of the bit in progress (PROP+PHASE1+PHASE2+4 of its set). The phase
error is e = q for q up to SP, and e = q-Q after the sample point. With J = SJW+1 quanta of
the set in use, the edge has this effect:

.. list-table:: Resynchronization on the delayed RX
   :header-rows: 1
   :widths: 40 60

   * - Phase error
     - Effect
   * - e = 0
     - None.
   * - e > 0 while ``can_txd_o`` was dominant in cycle c-1
     - None, because a node that sends dominant does not resynchronize on a late edge. In
       Split and Armed this is the case while the copies send dominant.
   * - 0 < e <= J, or -J <= e < 0
     - Cycle c+1 is the first clock of a bit, as after a hard synchronization.
   * - e > J
     - Phase segment 1 is lengthened by J quanta, so the sample point and the end of the bit
       move J quanta later.
   * - e < -J
     - Phase segment 2 is shortened by J quanta, so the bit ends J quanta earlier.

The edge is the one synchronization of its bit in every row, also when it moves nothing, so
a later edge before the next sample point is ignored. In an own frame the set in use is the
nominal one, and J is the nominal SJW+1.

The example below is the ACK slot of an own classical frame at 1 Mbit/s with the reset
timing (Q = 16, SP = 11, J = 1 quantum of 5 clocks). Offsets are clocks from the first
clock of the ACK slot on the copies' timing (offset 0), ``can_txd_o`` is recessive from the
CRC delimiter on, and the receivers' ACK is the first recessive-to-dominant edge of the
delayed RX in the slot. The last column applies when the copies disagreed at offset 0.

.. list-table:: Receivers' ACK at 1 Mbit/s, in clocks
   :header-rows: 1
   :widths: 22 10 10 34 24

   * - ACK edge at offset
     - q
     - e
     - Next bit boundary at offset
     - Flag from offset
   * - 3
     - 0
     - 0
     - 80
     - 80
   * - 7
     - 1
     - +1
     - 8, then 88
     - 8
   * - 12
     - 2
     - +2
     - 85
     - 85
   * - 72
     - 14
     - -2
     - 75
     - 75
   * - 77
     - 15
     - -1
     - 78
     - 78

These rules keep the bit boundaries on those of the transmitting copies. A copy starts
every bit it sends at a bit start, so within an own frame its agreed edges fall on the
counted bit starts. A copy that transmits recessive also resynchronizes on the edges of
other nodes, as at the ACK slot, where the receivers' ACK leaves no edge on its TX. The
channel sees those edges two clocks late, as the checker copy does, and moves its timing
with the copies. The echo of the copies' own dominant bits comes back with a positive phase
error while ``can_txd_o`` is dominant and is ignored, as the copies ignore it. In the data
phase the delayed RX comes back late by more than a data bit at 5 Mbit/s and above, so it
cannot time the copies' own data bits, and its late echo of those bits is not used up to
the end of the CRC delimiter.

The loop delay from ``can_txd_o`` to ``can_rxd_i``, plus 2 cycles of synchronizer, plus
STAGGER, must be shorter than the synchronization and propagation segments of the nominal
set together, so that arbitration and the ACK slot are sampled on the bus value. In CAN FD
frames it must also be at most the length of the CRC delimiter, so that the echo of own
data bits has ended when the delayed RX is used again. The
testbench has 12 clocks in total against 40 at 1 Mbit/s for classical frames, and a loop
delay of 14 clocks (18 in total) in the CAN FD tests.

.. list-table:: Nominal bit-rate settings used by the tests (PROP 6, PHASE1 3, PHASE2 3, 16 quanta)
   :header-rows: 1
   :widths: 30 20 50

   * - Bit rate
     - BRP
     - Clocks per bit
   * - 1 Mbit/s (reset value)
     - 4
     - 80
   * - 500 kbit/s
     - 9
     - 160
   * - 125 kbit/s
     - 39
     - 640

Data phase
~~~~~~~~~~

A channel also carries CAN FD frames with bit-rate switching in the frame format of
ISO 11898-1:2015. The TXD gate, the two-clock delay and the compare in every clock are the
same in both phases, so no bit on which the copies disagree reaches ``can_txd_o`` in either
phase. What the data phase changes is the timing that places the error flag.

The data set takes over at the sample point of a BRS bit of an FD frame whose value, as the
frame tracker takes it, is recessive. The rest of that bit is a phase segment 2 of the data
set. The nominal set takes back at the sample point of the CRC delimiter, where the rest of
the bit is a nominal phase segment 2, at the sample point at which the tracker finds an
error, also a nominal phase segment 2 from there, and at the start of the channel's own
error flag. A lockstep entry while the data set is in use also gives the nominal set back.
The cycle after the entry is then the first clock of a nominal phase segment 2, which ends
the bit in progress as at an error. Error flags, delimiters, the ACK field, EOF,
intermission and the idle count always use nominal bits.

Each channel has a frame tracker that follows the frame at the sample points of its timing.
It takes the value of ``can_txd_o`` during an own frame and the delayed RX otherwise. It
knows the following parts of the frame:

- SOF, then the arbitration field and control field of the base or extended format. FDF is
  the bit after IDE in the base format and the bit after RTR or RRS in the extended format.
  A dominant FDF is a classical frame, which is tracked to its CRC delimiter at nominal
  bits. A classical frame with RTR recessive has no data field.
- In an FD frame, the reserved bit, BRS, ESI and the DLC, which gives 0 to 8, 12, 16, 20,
  24, 32, 48 or 64 data bytes (a classical DLC above 8 gives 8 bytes).
- Dynamic stuff bits from SOF to the end of the CRC-15 sequence of a classical frame, and to
  the last bit of the data field (of the DLC without data) of an FD frame. In an FD frame no
  dynamic stuff bit follows that last bit, because the first fixed stuff bit takes its
  place.
- In an FD frame, a fixed stuff bit, the stuff count (the number of dynamic stuff bits
  modulo 8 in Gray code and an even parity bit), a fixed stuff bit after every fourth bit of
  the stuff count and CRC together, and a CRC of 17 bits up to 16 data bytes and of 21 bits
  above. A fixed stuff bit is the inverse of the bit before it, so the CRC field has 6 fixed
  stuff bits with CRC-17 and 7 with CRC-21.
- The CRC delimiter, which ends the frame for the tracker.

The tracker does not check the CRC, because the controllers do. A stuff violation (a sixth
equal bit where a dynamic stuff bit is due), a fixed stuff bit of the wrong value and a
dominant CRC delimiter are errors that end the frame for the tracker, which then waits for
the next start of frame. From a disagreement on, while the channel is Blocked, the tracker
finds no error. It takes the bit in which the copies disagreed as ``can_txd_o`` drove it,
which is recessive, so only the position of that bit can switch the parameter set. The
channel's own error flag and a lockstep entry, also one that leaves Split, end the frame
for the tracker.

The self-test injection is taken out before the agreed-edge check and the tracker, as it is
before the state machine and the TXD gate, so an injection never moves the timing or the
parameter set.

A disagreement in cycle D starts the error flag at the first bit boundary B > D of the
timing above, in whichever set is in use, as in the classical case (see `States`_). The six
bits of the flag and the eight bits of the delimiter are nominal bits from B. A copy sends a
wrong bit from its bit start, so a disagreement in a bit of the data phase flags exactly
one data bit after D, and the bits where the set switches give these cases:

- A disagreement on BRS: the tracker takes BRS recessive, the data set takes over at its
  sample point, and the flag starts at the end of the BRS bit's data phase segment 2.
- A disagreement on a fixed stuff bit: the bit is not taken as an error, and the flag starts
  at the end of that data bit.
- A disagreement on the CRC delimiter: the nominal set takes back at its sample point, and
  the flag starts at the end of the delimiter's nominal phase segment 2.
- A disagreement in the ACK field, EOF or intermission: the flag starts one nominal bit
  after D.

In the data phase of a received frame, including a frame whose arbitration the copies lost,
the bit boundaries follow the delayed RX with the data SJW. The flag is then placed on that
timing, within one data bit after D.

The CAN FD tests use the settings below, and the cycle counts that follow from them. The
clocks are counted from the first clock of the bit, and the sample point is the last clock of
phase segment 1.

.. list-table:: Data bit-rate settings used by the tests
   :header-rows: 1
   :widths: 16 10 26 12 12 24

   * - Data bit rate
     - BRP
     - PROP, PHASE1, PHASE2, SJW
     - Quanta
     - Clocks per bit
     - Sample point clock
   * - 2 Mbit/s
     - 1
     - 9, 4, 3, 3
     - 20
     - 40
     - 31
   * - 5 Mbit/s
     - 0
     - 6, 3, 3, 3
     - 16
     - 16
     - 11
   * - 8 Mbit/s
     - 0
     - 2, 2, 2, 1
     - 10
     - 10
     - 6

.. list-table:: Bits where the set switches, in clocks
   :header-rows: 1
   :widths: 28 24 24 24

   * - Nominal and data rate
     - BRS bit
     - CRC delimiter
     - Flag after a data-bit disagreement
   * - 500 kbit/s and 2 Mbit/s
     - 128 (120 + 8)
     - 72 (32 + 40)
     - D+40
   * - 1 Mbit/s and 5 Mbit/s
     - 64 (60 + 4)
     - 32 (12 + 20)
     - D+16
   * - 1 Mbit/s and 8 Mbit/s
     - 63 (60 + 3)
     - 27 (7 + 20)
     - D+10

The nominal sample point is clock 119 of 160 at 500 kbit/s and clock 59 of 80 at
1 Mbit/s, with a phase segment 2 of 40 and 20 clocks.

States
~~~~~~

.. list-table:: Guardian states
   :header-rows: 1
   :widths: 16 40 44

   * - State
     - ``can_txd_o``
     - Leaves when
   * - Split
     - main TX delayed by STAGGER
     - lockstep entry, to Armed (or Held on timeout)
   * - Armed
     - main TX delayed by STAGGER OR checker TX, so dominant only while both are dominant
     - a disagreement, to Blocked
   * - Blocked
     - recessive
     - the first bit boundary after the disagreement, to Flag
   * - Flag
     - dominant
     - six bit times, to Delimiter
   * - Delimiter
     - recessive
     - eight bit times, to Held
   * - Held
     - recessive
     - bus idle, to Armed. After a disagreement both copies are restarted first (never in
       fail-silent or fatal).

Only an Armed channel detects disagreements. In Armed, ``can_txd_o`` in cycle t is
``main_can_tx_i`` of cycle t-2 OR ``chk_can_tx_i`` of cycle t. A disagreement is a cycle in
which the two differ. TXD is therefore recessive in the disagreement cycle and never carries
a bit on which the copies disagree outside an error flag. Every bit passed through adds
exactly 2 clocks of delay from the main copy's TX.

After a disagreement in cycle D the channel is Blocked from D+1. The flag starts at the
first bit boundary B with B > D of the timing the copies use, whichever of these marks it
first:

- the counted end of the bit, with every synchronization on the delayed RX from D+1 on
  applied (see `Bit timing`_),
- an agreed edge of the copies, which is the first clock of a bit on their timing.

``can_txd_o`` is dominant from cycle B for six nominal bit times, then recessive. On an
agreed edge the flag is dominant from the edge's own cycle, so a flag is never a counted bit
late when the copies' timing has moved without the channel. From B on, edges of the copies
no longer move the timing. This holds at 125 kbit/s, 500 kbit/s and 1 Mbit/s, and in the
data phase at the data rates of `Data phase`_.

.. list-table:: Flag start, in clocks from the first clock of the bit on the copies' timing (offset 0)
   :header-rows: 1
   :widths: 60 40

   * - After the disagreement in D, with the counted end of the bit at N
     - Flag from
   * - No agreed edge from D+1 to N
     - N
   * - Agreed edge in E, with D < E < N
     - E
   * - Agreed edge in N
     - N
   * - Agreed edge after N
     - N, and the edge does not stretch the flag
   * - 1 Mbit/s, D = 0, N = 80, agreed edge at offset 76
     - 76

While the copies transmit, a bit boundary is the cycle in which a bit start of
``main_can_tx_i`` reaches ``can_txd_o``, STAGGER cycles after it. A copy sends a wrong bit
from its bit start, so D is itself a bit boundary and the flag starts exactly one bit time
after D, where the bit time is that of the bit in which D falls, as a synchronization edge in
that bit leaves it. A disagreement on the last bit of an end of frame flags from the first
bit of the intermission. If only the checker copy starts a frame, the timing is not synchronized to it,
and the flag starts within one bit time of D and is dominant for exactly six bit times.

After ``rst_ni`` every channel is Held and is Armed at the first bus idle, without a
restart.

Recovery
~~~~~~~~

In rollback mode a disagreement is the CAN slice mismatch of that cycle and starts a
rollback (see `Fault classes`_). The channel is masked out of the comparator from D+1. In
Held, the guardian pulses ``main_can_ctl_o.restart`` for that channel in the second cycle
of bus idle (the checker copy gets it STAGGER cycles later). The channel is Armed, and the mask removed,
STAGGER+2 cycles after that pulse, once both copies have restarted. The controller
configuration is kept, and the next frame goes out clean. A second disagreement on the same
channel within FTTI cycles of the first is fatal.

A rollback caused elsewhere does not disturb frames on which both copies agree. The copies
are not rolled back.

In fail-silent mode, and after any fatal fault, a channel that is in Blocked, Flag or
Delimiter finishes its flag and delimiter and then stays recessive. Every other channel
goes recessive from its next bit boundary and stays recessive until reset. No channel is
restarted.

On a lockstep entry the compare and flag state and the repeat window of every channel are
cleared, and the channel is Armed from the release, because the bit timing has kept running
and the entry waited for bus idle. A flipped main TX bit in the first bit after the entry is gated and flagged. A
channel that was put in Held by the entry (bus busy or stuck at ENTRY_TIMEOUT) is Armed at
bus idle without a restart pulse, because both copies were reset at the entry.

Guardians in voting
~~~~~~~~~~~~~~~~~~~

The guardians do not vote. A copy that differs from the other two has already seen the bus
differ from its own bits, so it ends the frame in a different state, and only an error frame
followed by a restart of every copy brings the copies together again.

In voting every channel compares the delayed main TX, ``chk_can_tx_i`` and ``thd_can_tx_i``
every clock, through two compares: the delayed main TX with the checker TX, and with the
third TX. In Armed, ``can_txd_o`` in cycle t is ``main_can_tx_i`` of cycle t-2 OR
``chk_can_tx_i`` of cycle t OR ``thd_can_tx_i`` of cycle t, so it is dominant only while all
three are dominant and still exactly 2 clocks behind the main. A disagreement is a cycle in
which either compare differs, which is the case when any copy differs from the others. It is
handled as a disagreement of rollback mode: Blocked from D+1, the flag at the next bit
boundary, the delimiter, Held, the restart of all three copies at bus idle and the re-arm
(see `Recovery`_). The third copies follow ``chk_can_ctl_o.restart``. The disagreement is
also the CAN slice mismatch of its cycle, which starts a rollback, and a second one on the
same channel within FTTI cycles is fatal.

An agreed edge in voting is a cycle in which all three copies change to the same value. An
edge of one or two copies alone is a disagreement and never moves the timing. The delayed RX
synchronizes the timing as in the lockstep modes, because it is the RX that both the checker
copy and the third copy see.

The CAN slice stays out of the odd-half decision, and a CAN slice flag of any pair is a
mismatch of rollback mode. An outvote of a half does not change any channel, because the
controller copies are not part of a half. At an entry into voting every channel is Armed
from the release and compares three copies. At an exit it compares two from the first cycle
of the new mode, and ``thd_can_tx_i`` is ignored from then on.

Self-test
---------

During every checkpoint in a lockstep mode that is not main-only, the block injects once
into each of the eight comparator slices and the four guardian channels, one injection per
cycle. Voting adds injections into the other two trees and the guardians' third inputs (see
`Self-test in voting`_). Let A be the cycle of the main's ``snap_ack``. Injection k is in cycle T = A+3+k,
into AW, AR, W, READY, TCM, RETIRE, CAN and CKPT for k = 0 to 7 and into guardian channels
0 to 3 for k = 8 to 11. An injection inverts one bit on the checker side of a compare in
cycle T only. It never reaches the halves, ``can_txd_o``, a guardian's state or flag,
``err_o``, a counter or an interrupt.

Bit rotation
~~~~~~~~~~~~

The bits of a slice are numbered as in its packed value. The valid is bit 0 of AW, AR and
W, with the struct above it, READY is {``b_ready``, ``r_ready``}, and bit c of the CAN slice
is channel c. The injected bit is P modulo the slice width, where P is the number of
self-tested checkpoints that have committed since the block left reset, so every XOR gate is
exercised over time. A guardian channel has a single bit. P changes only at a commit, so
after an abandoned checkpoint the next self-test, whatever triggers it, injects the same
bit of every slice again.

Checks
~~~~~~

Every check compares a register on the path that reports faults with a value that does not
come from that path: a constant, or the other unit's compare of the same CAN channel. A
stuck compare gate, net or register therefore shows as a *miss*.

.. list-table:: Self-test checks, injection in cycle T
   :header-rows: 1
   :widths: 24 40 36

   * - Target
     - Observed
     - Expected
   * - Slice (CAN channel not masked in T)
     - stage-2 slice flag in T+2
     - 1
   * - CAN slice, channel masked in T
     - the channel's compare ahead of the mask, through both stages, in T+2
     - inverse of the guardian's compare of the channel in T, ahead of the state gating
   * - Guardian channel Armed in T
     - the channel's disagreement register in T+1
     - inverse of the comparator's compare of the channel in T, ahead of the mask and
       the injection
   * - Guardian channel not Armed in T
     - the register of the channel's compare ahead of the state gating, in T+1
     - as for an Armed channel

Fault collection sees the outcome of every check in T+2, which is where it would see a
mismatch of cycle T, so a miss inverts ``err_o`` in T+3. The twelve checks of a self-test
fall in twelve different cycles.

For the slices, fault collection takes the per-group flags with the injected bit masked
out, so a divergence on any other bit in T still reaches ``err_o`` at D+3 as a mismatch. A
divergence on the injected bit itself cancels the injection and the slice flag is missing.
This is a miss, and it is not counted as a mismatch.

A guardian channel has one compare of the delayed main TX with the checker TX, and the
injection inverts the checker TX at the input of that compare. The compare is registered in
the channel's disagreement register, which reports the channel's disagreements to fault
collection while it is Armed. The state machine, the FTTI repeat check and that report take
the compare with the injection removed again, so in a working channel they follow the
copies' own disagreement in every cycle, T included. A disagreement of the copies in T is
handled as in any other cycle (Blocked from T+1, flag, IRQ_CAN and the CAN slice mismatch),
and its check passes because the expected value follows the copies. ``can_txd_o`` is formed
from the copies' TX, and the CAN slice compares the copies' TX, so neither sees the
injection.

A channel that is masked or not Armed is observed ahead of the mask and the state gating.
Its expected value follows the copies, so a recovering channel whose copies differ never
causes a miss.

Misses
~~~~~~

In fail-silent mode a miss is fatal (CAUSE_SELFTEST) and the checkpoint does not commit.

In rollback mode the first miss of a slice or guardian channel is a recoverable fault with
S = T+2, handled as a mismatch would be (see `Rollback`_):

- ``err_o`` inverts in T+3 and runs the recoverable pattern, the FTTI timer starts,
  CNT_ROLLBACK counts and IRQ_RECOVERABLE is raised. CNT_MISMATCH and IRQ_CAN count only a
  mismatch or guardian disagreement seen in the same cycle.
- The checkpoint is abandoned as by any rollback before its commit. The rollback restores
  the last committed checkpoint, which is the one before the checkpoint whose self-test
  missed.
- The rollback counts towards RB_LIMIT. A miss that comes when the count has reached
  RB_LIMIT escalates in S+1 (CAUSE_RB_REPEAT), as a mismatch does.

The block keeps a repeat flag for each slice and each guardian channel. A recoverable miss
sets the flag of its slice or channel, a passing check of that slice or channel clears it,
and ``rst_ni`` clears every flag. A miss while the flag is set is the second miss of the
same bit in a row, because P has not moved. It is fatal (CAUSE_SELFTEST), and no rollback
starts. A check that is never made, because its checkpoint was abandoned first, leaves the
flag as it is. A commit needs every check to pass, so all flags are clear after a commit
that ran the self-test.

A miss during a mode-change checkpoint is handled in the effective mode, like a mismatch. In
rollback mode the change stays pending and is served by a later checkpoint, whose self-test
repeats the missed bit.

A rollback start or a fatal fault in cycle S ends the self-test. No check is made from S+1,
and an injection from S+1 on (at most in S+1 and S+2) has no effect outside the self-test. A self-test therefore has at
most one miss. No checkpoint runs during a rollback, so a miss never meets a rollback that
is under way.

This holds for every S from A+1 up to and including A+16, the cycle of the last check. A
rollback start or fatal fault in A+1 ends the self-test before its first injection, and one
in A+16 comes after the last check has been made. A self-test that is ended this way never
passes, even when every check it made has passed, because its checkpoint is abandoned.

Self-test in voting
~~~~~~~~~~~~~~~~~~~

In voting the self-test injects once into each of the three trees of every slice and into
the checker input and the third input of every guardian channel, 32 injections in all, one
per cycle in T = A+3+k. The first twelve are those of the lockstep modes.

.. list-table:: Injections in voting
   :header-rows: 1
   :widths: 16 84

   * - k
     - Target
   * - 0 to 7
     - AW, AR, W, READY, TCM, RETIRE, CAN and CKPT, main-checker tree
   * - 8 to 11
     - Guardian channels 0 to 3, checker input
   * - 12 to 19
     - AW to CKPT in the same order, main-third tree
   * - 20 to 27
     - AW to CKPT in the same order, checker-third tree
   * - 28 to 31
     - Guardian channels 0 to 3, third input

An injection into the main-checker tree inverts the checker's bit, and one into the
main-third or checker-third tree inverts the third half's bit, inside that tree only. Every
tree uses the same bit P. The last check is in A+36, so a checkpoint's self-test takes about
three times as many cycles as in the lockstep modes, and with 96 words it still ends before
the commit. While a half is out after an outvote, the injections into its two trees are
neither made nor checked, and their cycles stay empty. The guardian injections are made in
every voting checkpoint, because the controller copies are never outvoted.

The checks follow the table under `Checks`_, with these additions:

- A slice injection is checked on the stage-2 flag of its own tree in T+2.
- A guardian channel's disagreement register holds the OR of its two compares (the delayed
  main TX with the checker TX, and with the third TX), and an injection inverts its input at
  its own compare. The check observes that compare, registered, in T+1. The expected value
  is the inverse of the comparator's compare of the same pair of the channel in T, ahead of
  the mask, the tree enable and the injection.
- For a masked channel, the CAN slice check of the main-checker and main-third trees expects
  the inverse of the guardian's compare of that pair in T, and the check of the
  checker-third tree expects the inverse of the XOR of the guardian's two compares.

Misses are handled as in rollback mode. There is one repeat flag for each injection target (a
tree of a slice, an input of a guardian channel). A rollback start or fatal fault ends the
self-test as above, for every S from A+1 up to and including A+36.

Registers
---------

The registers are on APB4 with zero wait states. Out of reset every access completes in its
first access cycle. The response comes from registers. ``prdata`` and ``pslverr`` are
decided in the setup phase (``psel`` = 1, ``penable`` = 0) and shown in the access phase,
and they are 0 in every other cycle. ``pready`` comes from a flop. While the block is in
reset ``pready``, ``prdata`` and ``pslverr`` are 0, and in R0 ``pready`` is still 0 (see
`Reset of the block`_). An access phase with ``pready`` at 0 decides the response again,
and the access completes in the next cycle.

A read returns the register as it was in its setup phase. A value that changes in the setup
cycle or later (a counter increment, an IRQ_STATUS event, STATUS or FAULT_CAUSE) is
returned by the next read. A write still takes effect at the end of its access phase, and
the refusal that ``pslverr`` shows is exactly the one applied, because the state it depends
on (KEY, the lock and the offset) only changes at the end of an access phase. ``pstrb`` selects
the bytes written, and a KEY or MODE write is decoded from the data after masking with
``pstrb``. ``pprot`` is ignored. ``pslverr`` is 1, and a write has no effect, for an
unmapped offset, for a write to a read-only register and for a configuration write while
configuration is closed or locked. Unmapped offsets and
reserved bits read 0.

Writing KEY_OPEN (0xA5C35A3C) to KEY opens configuration writes. Writing KEY_LOCK
(0x4C4F434B) closes and locks them until reset. Any other value written to KEY closes them.
While locked, every KEY write is refused. A refused configuration or KEY write raises
IRQ_LOCKED_WR.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x464C4D12
     - Block identifier. Bits 31:8 are "FLM" in ASCII, bits 7:4 the major and bits 3:0
       the minor release number (1.2).
   * - 0x004
     - KEY
     - W, R
     - 0
     - Write KEY_OPEN or KEY_LOCK. Reads {30'b0, locked, open}.
   * - 0x008
     - MODE
     - config
     - 0
     - Write: bits 1:0 requested mode (3 is voting). Read: bits 1:0 effective mode, bit 4
       change pending.
   * - 0x00C
     - CKPT_TIMER
     - config
     - 0
     - Cycles between checkpoints, a 32-bit count, 0 is off (see `Triggers`_).
   * - 0x010
     - CKPT_REQ
     - W
     - 0
     - Bit 0: writing 1 requests a checkpoint. Reads 0.
   * - 0x014
     - FTTI
     - config
     - 16384
     - Fault-tolerant time interval, a 32-bit count of cycles.
   * - 0x018
     - RB_LIMIT
     - config
     - 3
     - Bits 7:0, rollback limit to one checkpoint, 0 is off.
   * - 0x01C
     - ENTRY_TIMEOUT
     - config
     - 131072
     - Longest wait for CAN bus idle on lockstep entry, a 32-bit count of cycles.
   * - 0x020 + 8i
     - SE_BASEi
     - config
     - 0
     - Base of side-effecting window i (i = 0 to 3).
   * - 0x024 + 8i
     - SE_MASKi
     - config
     - 0
     - Mask of window i, 1 bits are compared.
   * - 0x040
     - SE_EN
     - config
     - 0
     - Bits 3:0 enable the windows.
   * - 0x044
     - CAN_WIN
     - config
     - 0
     - Bits 31:16 window base, bit 0 enable.
   * - 0x050 + 4c
     - CAN_BTc
     - config
     - 0x00033604
     - {sjw[21:20], phase2[19:16], phase1[15:12], prop[11:8], brp[7:0]} of channel c.
   * - 0x060
     - IRQ_STATUS
     - W1C
     - 0
     - Bits 10:0, see `Reset request and interrupt`_.
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - Bits 10:0.
   * - 0x070
     - STATUS
     - RO
     - 0
     - [1:0] mode, [2] rollback or restore active, [3] fatal, [5:4] slot valid, [6]
       newest slot (1 while no slot is valid), [7] mode change pending, [8] configuration
       open, [9] configuration locked, [15:12] CAN channel Armed. Bit 2 is set from S+1 of
       a rollback to H-1, and through the restore of a lockstep entry, an entry into voting
       or a resynchronization from the cycle before its half resets are asserted to H-2,
       where H is the cycle in which the main's ``halt`` falls at the release. When a fatal
       fault stops a rollback or restore, including a rollback that escalates at its start,
       the bit stays set until the block is reset.
   * - 0x074
     - SLOT0_SEQ
     - RO
     - 0
     - Sequence number of slot 0 when valid, else 0.
   * - 0x078
     - SLOT1_SEQ
     - RO
     - 0
     - Sequence number of slot 1 when valid, else 0.
   * - 0x07C
     - FAULT_CAUSE
     - RO
     - 0
     - [3:0] first fatal cause (``flm_cause_e``).
   * - 0x080
     - CNT_MISMATCH
     - counter
     - 0
     - Comparator mismatch events, recoverable or fatal, outvotes included.
   * - 0x084
     - CNT_ROLLBACK
     - counter
     - 0
     - Rollback starts, including one that escalates.
   * - 0x088
     - CNT_TORN
     - counter
     - 0
     - Invalid slots found by the slot check after reset, target slots of checkpoints
       abandoned by a rollback after ``snap_ack``, and committed slots that fail the
       check of a rollback.
   * - 0x08C
     - CNT_CORRECTED
     - counter
     - 0
     - Corrected log entries replayed, slot checks that corrected a word, and corrected
       held write beats and commands.
   * - 0x090
     - CNT_COMMIT
     - counter
     - 0
     - Committed checkpoints.
   * - 0x094
     - CNT_VOTED
     - counter
     - 0
     - Outvotes.
   * - 0x098
     - VOTE_STATUS
     - RO
     - 0
     - [1:0] last odd half (``flm_odd_e``: 0 none, 1 checker, 2 third), 0 until the first
       outvote, [2] a resynchronization is pending or under way, [3] an odd half is out of
       the compare. Bits 2 and 3 are set from E+1 of an outvote to the cycle after the
       release of its resynchronization, or to S+1 of a rollback that cancels it.
   * - 0x0A0 + 4c
     - CAN_DBTc
     - config
     - 0x00033604
     - Data-phase bit timing of channel c, fields as in CAN_BTc (see `Data phase`_).

Counters are 16 bits in bits 15:0 and saturate at 0xFFFF. A counter counts events by the
cycle in which fault collection sees them: E of a mismatch or fatal fault, S of a rollback,
the commit cycle, the cycle of a torn slot report, the cycle of each correction and E of an
outvote. An
event of cycle t is added at the end of t+1 at the earliest.

Any write clears a counter. A write whose access phase is in cycle C sets the counter to
the number of its events in cycles C and later. Every event of cycle C-1 or earlier is
removed, even when it has not been added yet. An event of cycle C is added after the clear,
so a single event in C makes the counter read 1 from C+2.

CNT_CORRECTED counts every correction once, but it rises by at most one per cycle.
Corrections that come in the same cycle (a log entry, a slot check and a held beat) are
added in consecutive cycles, and none is lost. A clear in cycle C discards the corrections
that still wait to be added, because they are from C-1 or earlier. The corrections of cycle
C itself are kept and added from C+1, one per cycle. An IRQ_STATUS bit whose event
comes in the cycle of a W1C write that clears it stays set. STATUS, SLOTn_SEQ and the slot
valid bits change at the end of the slot check after reset, one cycle after every
``snap_ack`` (the target's valid bit clears) and at every commit. A rollback changes none
of them. The
FAULT_CAUSE codes are:

.. list-table:: Fatal causes
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Cause
   * - 0
     - CAUSE_NONE
     - no fatal fault
   * - 1
     - CAUSE_MISMATCH
     - mismatch in fail-silent mode
   * - 2
     - CAUSE_RB_MISMATCH
     - mismatch after the rollback re-arm
   * - 3
     - CAUSE_LOG_UE
     - uncorrectable or out-of-sequence log entry
   * - 4
     - CAUSE_NO_SLOT
     - the committed slot failed its check at a rollback or lockstep entry
   * - 5
     - CAUSE_FTTI
     - recovery overran the FTTI
   * - 6
     - CAUSE_SELFTEST
     - latent fault found by the self-test
   * - 7
     - CAUSE_CAN_REPEAT
     - second CAN disagreement within the FTTI
   * - 8
     - CAUSE_RB_REPEAT
     - rollback limit to one checkpoint reached
   * - 9
     - CAUSE_CAN_FAILSILENT
     - CAN disagreement in fail-silent mode
   * - 10
     - CAUSE_CB_UE
     - uncorrectable held write beat or command
   * - 11
     - CAUSE_SE_REPLAY
     - re-run side-effecting read differs from the read record

Requests that meet
------------------

Wherever two requests can meet on one address or resource, the outcome is fixed here or the
order is stated to be free.

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Store in t, load of the same doubleword in t+1
     - The load returns the stored data (forwarding).
   * - Load in t, store to the same doubleword in t+1
     - The load returns the data from before the store.
   * - Stores to one doubleword in back-to-back cycles
     - Each logs the content left by the one before. A rollback restores the content from
       before the first.
   * - Store accepted in the ``snap_ack`` cycle
     - It belongs to the closing interval (number below mark) and is not undone by a
       rollback to that checkpoint.
   * - Store waiting unaccepted at ``snap_ack``
     - It belongs to the next interval.
   * - Store presented while the log holds 1,024 live entries
     - Not accepted until a commit moves base. The store is younger than the snapshot
       boundary, so the checkpoint completes.
   * - Stores accepted before a rollback start, still in the tap
     - They are written and logged, then undone by the replay.
   * - AW or AR presented in the ``snap_ack`` cycle
     - Not accepted, because ``aw_ready`` and ``ar_ready`` are 0 while ``snap_req`` is 1.
       It belongs to the next interval.
   * - AW waiting unaccepted at ``snap_ack`` (full buffer)
     - It belongs to the next interval and is accepted once the commit frees room.
   * - Commit and mismatch detected in one cycle
     - The commit stands. A rollback restores the new checkpoint.
   * - Mismatch detected before the commit cycle
     - The checkpoint is abandoned and its slot left torn, counted once in CNT_TORN when
       the rollback starts after ``snap_ack``. The rollback restores the previous
       committed checkpoint from the other slot.
   * - Rollback and a slot write in flight
     - The write lands first. The read of the committed slot waits for it.
   * - Timer or software trigger during a checkpoint, before its ``snap_ack``
     - Served by that checkpoint.
   * - Trigger during a checkpoint, after its ``snap_ack``
     - Merged into the next checkpoint, which starts after this one commits.
   * - Software request whose checkpoint is abandoned by a rollback
     - The request is not repeated.
   * - Trigger during a rollback
     - Served by a checkpoint after the release.
   * - Two triggers in one cycle
     - One checkpoint.
   * - Read to a page held by a write
     - The read waits until no write holds the page, unless it is an SLVERR burst (see
       `Page ordering`_). Other pages are not ordered against held writes.
   * - Side-effecting read and page hold together
     - Both conditions must hold before the read is accepted.
   * - Rollback while a side-effecting read waits unaccepted
     - The read has no record. It is presented again after the restore and issued once.
   * - Rollback or fatal fault seen in t+1 to t+4 of a side-effecting read accepted in t
     - The read is dropped and allocates no record, and the device never sees it. After a
       rollback the read is presented again and issued once.
   * - Snapshot while a side-effecting read waits for its compare or is on the bus
     - The snapshot follows the read. The commit of that checkpoint frees the read's
       record, whether or not the bus or the main has answered.
   * - Rollback after a side-effecting read was issued, response in flight, while its
       record lives
     - The read stays on the bus until accepted, its response fills the record, and the
       re-executed read is answered from the record. The device sees one read.
   * - Rollback after a side-effecting read was answered, while its record lives
     - The record is pending. The re-executed read is answered from the record, and
       ``main_irq_o`` is 0 from S+1 until the main takes that answer.
   * - Rollback after the commit that freed a side-effecting read's record
     - Nothing is pending, and ``main_irq_o`` is not masked from S+1. The restored state
       follows the read, which is not run again, and a response still on the bus is
       discarded. A later side-effecting read, with the same AR fields or others, is an
       ordinary one. It waits for its own checkpoint, reaches the device once and returns
       the device's data.
   * - Second side-effecting read presented while the first read's record lives
     - Held at the port as any side-effecting read. Its checkpoint's ``snap_ack`` comes
       after the first read's acceptance, so the first record is freed by that checkpoint's
       commit at the latest, and the second read then allocates the only record.
   * - Rollback with an AR, AW or W presented on ``axi_req_o``
     - Held stable until accepted. A released write completes, read responses are
       discarded.
   * - Bus response and rollback start in one cycle
     - The response is discarded (or fills a living record).
   * - B or R presented to the main at the rollback start or a fatal fault
     - Stays presented with its payload until the main's handshake or the cycle before
       ``main_rst_no`` falls. A handshake from S on changes nothing in the block.
   * - AW, W or AR handshake of the main in the rollback start cycle
     - Discarded. The request is never held, issued or counted.
   * - Re-run read with an AR field different from a pending record
     - Fatal (CAUSE_SE_REPLAY). The read is never accepted, and the device never sees
       it.
   * - Two writes to one address in one interval
     - Both are released, in acceptance order.
   * - Write and CAN window write
     - Released in acceptance order. Completion order between bus and CAN copies is free.
   * - Uncorrectable held beat while older writes wait for the bus
     - The older writes leave in full. The AW of the write with the bad beat is never
       presented, and neither is any later write.
   * - Uncorrectable held beat in a CAN window write
     - No access of that write or of a later one reaches ``main_can_reg_o`` or
       ``chk_can_reg_o``.
   * - Upset in a held beat of a write that a rollback drops
     - The beat is never read. Nothing is counted or reported.
   * - Beat RAM read and write in one cycle
     - Never of one word (see `Held beat check`_).
   * - Uncorrectable held beat or command during a rollback
     - Fatal (CAUSE_CB_UE). The writes before it leave in full, and the halves are not
       released.
   * - Uncorrectable held beat or command and a recoverable mismatch seen in one cycle
     - One fatal event with CAUSE_CB_UE. No rollback starts, and neither CNT_MISMATCH nor
       CNT_ROLLBACK counts.
   * - Uncorrectable held beat or command after an earlier fatal fault
     - The release stops there. There is no new event, and FAULT_CAUSE keeps the
       first cause.
   * - Corrected held beat and a corrected log entry or slot check in one cycle
     - Each counts once in CNT_CORRECTED, in consecutive cycles.
   * - Uncorrectable held command while older writes wait for the bus
     - The older writes leave in full. No beat of that write is read, and neither it nor
       any later write leaves.
   * - Uncorrectable held command and an uncorrectable beat of the same write
     - One fatal event at the command's E. The beats are never read or counted.
   * - Uncorrectable held command of a later write while an older write's last beat is
       read
     - One fatal event at the first of the two E. The older write leaves in full, unless
       one of its own beats is uncorrectable, in which case the release stops at that beat.
   * - Uncorrectable held beat and a later write's command taken before the beat's E
     - The command is decoded, and a correction of it counts. No command is taken from
       the beat's E on.
   * - Upset in a held command in or before its take cycle T, and after it
     - A flip in T or earlier is seen by the check. A flip after T is neither corrected,
       counted nor reported.
   * - Upset in a held command of a write that a rollback drops
     - The command is never decoded. Nothing is counted or reported.
   * - Bus B of a younger write before the B of an older one (other ID)
     - The younger write has finished but keeps its entry until every older write has
       finished. ``aw_ready`` counts it.
   * - Read of the CAN window and a released window write on ``main_can_reg_o``
     - Never interleaved. The write waits for a read that has started, a read waits for a
       write that has started, and the write goes first when both would start in one cycle.
   * - Flipped error-burst flag in a held command
     - Corrected. An error burst is still skipped, and a bus or window write still leaves.
   * - Corrected held command and a corrected beat in one cycle
     - Each counts once in CNT_CORRECTED, in consecutive cycles.
   * - APB write to a counter and its hardware increment in one cycle
     - The counter reads 1.
   * - W1C write to IRQ_STATUS and the event of that bit in one cycle
     - The bit stays set.
   * - MODE write during a mode change
     - The running change completes to its target. The new request is served afterwards.
   * - MODE write during a rollback
     - Pending, served by a checkpoint after the release. Unless the change waits for a
       read record (next row), the checkpoint is requested in H+1, and ``snap_req`` and
       ``halt`` rise in H+2 when no checkpoint is in progress (see
       `Changes after a rollback`_).
   * - MODE write to 0 or 2 during a rollback that leaves a read record pending (rollback
       mode or voting)
     - Pending through the release until the main takes the answer of the re-run read from
       the record in h. The checkpoint is requested in h+2, ``snap_req`` and ``halt`` rise
       in h+3 when no checkpoint is in progress, and its commit frees the record. The
       device sees the read once.
   * - MODE write that changes between rollback mode and voting, during a rollback that
       leaves a read record pending
     - No wait for the record. The checkpoint is requested in H+1, and the record stays
       pending through the change unless the re-run read was accepted before the change's
       ``snap_ack`` (see `Side-effecting reads`_).
   * - MODE write with its access phase in A after the release, while the main has not
       taken the answer of the re-run read
     - To 0 or 2 the change waits, pending from A+2, and requests its checkpoint in the
       later of A+2 and h+2. A change between rollback mode and voting does not wait and
       requests it in A+2.
   * - Outvote while a change to 0 or 2 waits for a read record
     - The change gives way to a resynchronization, whose ``snap_req`` and ``halt`` rise in
       E+4, or in E+3 when the main takes the answer in E (see `Resynchronization`_). The
       change stays pending and waits again after the resynchronization's release while
       the mask is on.
   * - Rollback while a change to 0 or 2 waits for a read record
     - The change waits through the rollback. A rollback that finds the record living
       makes it pending again, and the change waits for the answer of the new re-run read.
       One that finds it freed by a commit ends the mask in S+1, and the checkpoint is
       requested in H+1.
   * - MODE write to 3 while a change to 0 or 2 waits for a read record
     - The wait goes on. The waiting change runs to its target when the main has taken the
       answer, and its commit frees the record. An entry into voting from the new mode
       follows.
   * - Lockstep entry and a frame on the bus
     - The entry waits for bus idle on every channel, at most ENTRY_TIMEOUT cycles. The
       frame finishes undisturbed. On expiry the busy channels enter Held and are Armed
       at bus idle without a restart.
   * - Mismatch during a self-test injection, on another bit
     - Reaches ``err_o`` at D+3. The injection is not reported.
   * - Divergence on the injected bit of a slice in the injection cycle T
     - A miss, seen in T+2, with the ``err_o`` edge in T+3. Not counted in CNT_MISMATCH.
   * - Second mismatch before the re-arm
     - Part of the first event, no new edge.
   * - Second mismatch after the re-arm
     - Fatal, ``err_o`` edge at its D+3.
   * - Guardian disagreement and CAN slice mismatch of one cycle
     - One event, seen by fault collection in D+2. In fail-silent mode the cause is
       CAUSE_CAN_FAILSILENT.
   * - Several fatal causes in one cycle
     - FAULT_CAUSE takes the first in the order given under `Fault classes`_.
   * - Self-test injection into a masked CAN channel
     - Observed before the mask. It does not reach the CAN slice flags.
   * - Disagreement of the CAN copies in a guardian channel's injection cycle
     - Handled as a disagreement in any other cycle. The check passes, and there is no
       miss.
   * - First self-test miss and a mismatch or guardian disagreement seen in one cycle,
       rollback mode
     - One recoverable event and one rollback. CNT_MISMATCH and CNT_ROLLBACK count once
       each, and the repeat flag of the missed slice or channel is set.
   * - Second miss in a row of one bit and a recoverable mismatch seen in one cycle
     - One fatal event with CAUSE_SELFTEST. No rollback starts, and neither CNT_MISMATCH
       nor CNT_ROLLBACK counts.
   * - Self-test miss and another fatal cause seen in one cycle
     - One fatal event. FAULT_CAUSE follows the order under `Fault classes`_, and no
       rollback starts.
   * - First self-test miss when the rollback count has reached RB_LIMIT
     - The rollback starts in T+2 and escalates in T+3 (CAUSE_RB_REPEAT). ``err_o`` shows
       the recoverable edge in T+3 and the fatal edge in T+4.
   * - Self-test miss during a mode-change checkpoint
     - Handled in the effective mode. In rollback mode the change stays pending, and the
       checkpoint that serves it repeats the missed bit.
   * - Rollback from a mismatch before the repeated bit is checked
     - The repeat flag stays set, and the next self-test repeats the bit.
   * - Divergence on the injected bit of the AW or W slice in the compare of a write's last
       handshake, fail-silent mode
     - A miss, fatal (CAUSE_SELFTEST). The write never reaches ``axi_req_o`` or the CAN
       copies.
   * - Write to CNT_CORRECTED while corrections wait to be added
     - The waiting corrections are discarded. Corrections of the write's own access cycle
       and later are counted (see `Registers`_).
   * - Reset during a checkpoint, up to the cycle after its commit
     - Once a word of the checkpoint has reached the target slot, the slot is torn,
       because header word 1 reaches the RAM at the end of the cycle after the commit. The
       slot check after reset counts it and continues the sequence from the other slot,
       which keeps its checkpoint. Before that the target slot keeps its content, so an
       older checkpoint there is found valid and older than the other slot, and nothing is
       counted for it. A reset asserted in mid-write spoils at most the addressed word of
       the target slot.
   * - Trigger or mode request during the slot check after reset
     - Pending. The first ``snap_req`` rises one cycle after STATUS first shows the
       result of the check, and the checkpoint goes to the slot and sequence that the
       check chose.
   * - Reset during a rollback
     - The TCM may be partly replayed. The block starts in fail-silent mode and never
       restores a checkpoint from before the reset.
   * - Outvote seen in the commit cycle C of a checkpoint
     - The commit stands. The resynchronization's ``snap_req`` rises in C+5, and no
       checkpoint in progress is added to its bound.
   * - Outvote during a checkpoint, before or after its ``snap_ack``
     - The checkpoint finishes without the odd half, in its compare and in the rest of its
       self-test, and commits as usual. The resynchronization's ``snap_req`` rises in the
       fifth cycle after that commit.
   * - Main-checker and main-third flags set, checker-third clear, in one cycle
     - A fault of the main, not an outvote. The rollback starts in E.
   * - Outvote pattern of one half and the remaining pair's flag in one cycle
     - All three pairs are set, a mismatch of rollback mode. No outvote.
   * - Faults of the checker and of the third half in two slices in one cycle
     - The combined flags of all three pairs are set, a mismatch of rollback mode. No half
       leaves the compare.
   * - Outvote pattern and a CAN slice flag, guardian disagreement or self-test miss in one
       cycle
     - One recoverable event and one rollback. CNT_VOTED does not count, and no
       resynchronization is requested.
   * - Outvote in a self-test injection cycle, on another bit
     - The injection is masked out of the decision, and the outvote is taken as in any
       other cycle.
   * - Divergence on the injected bit of a tree that cancels the injection in T
     - A miss, which is a mismatch of rollback mode, so the cycle is one recoverable event
       with a rollback and no outvote. A divergence on that bit that does not cancel the
       injection is decided on the masked flags as in any other cycle.
   * - Outvote and a MODE write, or a MODE write during a resynchronization
     - The request is pending and is served by a mode-change checkpoint after the
       resynchronization's release.
   * - Outvote while a mode-change checkpoint is in progress
     - The checkpoint commits as an ordinary one, and the change stays pending.
   * - Outvote seen in t+1 to t+4 of a side-effecting read accepted in t
     - The read is not dropped and goes to the system as without the outvote.
   * - Mismatch of the remaining pair before the resynchronization commits
     - Rollback to the last committed checkpoint. All three halves are restored, the
       outvote ends and the resynchronization is cancelled.
   * - Mismatch of rollback mode in the commit cycle of the resynchronization
     - The commit stands, and the rollback restores that checkpoint. The resynchronization's
       restore is not started.
   * - Mismatch from the re-arm of a resynchronization's restore up to its release
     - Fatal (CAUSE_RB_MISMATCH).
   * - Reset during a resynchronization
     - The resynchronization ends. The block leaves reset in fail-silent lockstep with the
       third half held. The target slot is torn once a word of the checkpoint has reached
       it, up to the cycle after the commit, and before that it keeps its content, as for a
       reset during any checkpoint.
   * - One CAN copy differs from the other two in voting
     - A disagreement of rollback mode: flag at the next bit boundary, restart of all three
       copies at bus idle, and a rollback. TXD never carries the differing bit.
   * - Entry into voting and a frame on the bus
     - The entry waits for bus idle on every channel, at most ENTRY_TIMEOUT cycles, and
       resets every copy at that idle. The frame finishes undisturbed.
   * - Exit from voting and a frame on the bus
     - The main and checker copies are kept, and the frame finishes undisturbed.
   * - KEY_LOCK and a later KEY_OPEN
     - The KEY_OPEN is refused until reset.

Protocol models
---------------

Two Rumur models check the ordering rules of this document at small sizes. They are
``dv/model/interval.m`` and ``dv/model/tap.m``, and ``make model`` runs both. Their sizes
and what they leave out are listed in the verification notes, together with the test
that covers each counterexample they produced.

The interval model runs the rollback mode, and one change out of it, as messages between
the main half, the tap and log, the commit buffer, the bus and device, the checkpoint
controller, the rollback engine and the mode controller. A program of seven operations
(two stores of constants, two posted writes, a side-effecting read, a store of the value
read and a second side-effecting read with the same AR fields) runs against a one-write
buffer and a two-entry log, with up to three mismatches, a reset, torn slots and
restarts. The main may take a snapshot after its read is accepted and before it takes the
answer.

Software can write MODE to fail-silent once in a run, at any point, also during a
rollback. The change waits while a rollback runs and while the main's interrupt mask of a
read record is on. It then requests a mode-change checkpoint, and the main stays halted
from its ``snap_ack`` up to the commit. A rollback before the commit abandons that
checkpoint and the change waits again. After the commit the mode is fail-silent. The
buffer clears its record, a mismatch is fatal, and a side-effecting read waits only for
its compare before it goes to the bus.

The model checks that the TCM equals the restored checkpoint after every rollback, that
committed writes leave once and in order, that no write of an uncommitted interval leaves,
that each side-effecting read reaches the device once and returns its own data, in
rollback mode after every earlier write, that a read is taken for a re-run only of its own
record, that a record never outlives the first commit of a checkpoint whose snapshot
followed its read, that interrupts stay masked until the main takes the answer from the
record, and that every run can finish with its mode change done.

The tap model runs the store pipeline cycle by cycle: acceptance by the ready flop with the
read of the old doubleword, the write of the store's own bytes one cycle later, the merge
into the forwarding register behind the one forward mux, the log append from the
registered old data, and the replay at one entry per cycle through the write register. A
read of the doubleword written in the same cycle returns a wrong value, so any use of it
fails a check. Snapshot,
commit and rollback can come in any cycle, and the log can fill. It checks that every
logged old value is the memory content before its store, that loads see the newest data,
that no store is lost or logged twice, that no append overwrites a live entry and that the
TCM equals the restored checkpoint after the replay.

The models led to these rules, which are stated in the sections above:

- The level triggers of a checkpoint must drop once a commit no longer helps. With a full
  buffer whose writes were all committed, the first version of the interval model started
  checkpoint after checkpoint while the writes drained.
- The read record lives until the first commit of a checkpoint whose ``snap_ack`` came
  after the read was accepted (after a rollback, after the re-run read was accepted).
  Freeing it later fails, because a rollback to a checkpoint that follows the read then
  leaves the record pending. The next side-effecting read of the re-executed path is
  answered with stale data, or is taken for a differing re-run and is fatal.
- The replay must wait until no store is left in the append stage, because the log RAM has
  one port. Starting it one cycle earlier puts a replay read and an append in one cycle.
- Every store takes its sequence number at acceptance, and the full check counts accepted
  stores. A mark or a full check taken from the append pointer fails both models.
- A load or store in the cycle after a store to its doubleword reads the macro while that
  store writes it, so it must take the forwarded merged value. Without the forward mux the
  tap model fails with a store followed by a load of the same doubleword. A request two
  cycles after the store needs no forwarding.
- The ready flop must be set from the live count that includes the store accepted in its
  own cycle. Set from the count at the start of the cycle, it lets back-to-back stores make
  1,025 live entries.
- The rollback restores the slot of the last commit since reset, which the block holds in
  registers. The interval model takes that slot and checks that its mark is the log base.
- A change from rollback mode to fail-silent must not start while the main's interrupt
  mask of a read record is on, and the same holds for split. The change's checkpoint then
  follows the re-run read, and its commit frees the record. With the earlier rule, which
  waited only for the rollback, the change committed after the release and before the
  re-run read, the record was cleared, and the re-run read reached the device a second
  time.

We also had to decide the following, where the earlier descriptions of the design were
silent:

- The commit is in cycle L+8 after the main's last stream word, so that the outcome of a
  mismatch close to the commit can be predicted from D.
- A checkpoint takes its sequence number when ``snap_req`` rises, and the number of an
  abandoned checkpoint is not reused.
- A side-effecting read needs a checkpoint whose ``snap_ack`` came while it waited. Its
  record is allocated when the read is issued, after the compare of its acceptance cycle,
  and a read dropped before then has none.
- RB_LIMIT counts completed rollbacks to one checkpoint, and the fault after the last
  allowed one escalates one cycle after its rollback start.
- The torn counter counts a slot at the slot check after reset, at a rollback that
  abandons a checkpoint after its ``snap_ack``, and when the committed slot fails the check
  of a rollback.
- The TCM write port carries the store's own data and strobes from flops, and the macro
  merges the bytes. The merged doubleword exists only in the forwarding register, and the
  old doubleword only in the log entry register.
- A handshake in the rollback start cycle S is discarded, because ``ready`` is a flop and
  cannot fall in S. A store there takes no sequence number and never reaches the write
  port, and a load there is not answered.
- A replay write passes through the same write register as a store, so it reaches the
  macro one cycle after the log's output stage. The last one is written in the cycle in
  which the replay reports done, before the release.
- The read for a store is made in split mode too, because the forwarding register needs
  the old doubleword there as well.
