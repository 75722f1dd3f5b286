// Message handler registers and host buffer halves

module stg_msg_host
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers,
    parameter int unsigned PayloadWords = TbufWords,
    localparam int unsigned DataWordW = $clog2(PayloadWords),
    localparam int unsigned HostRamAddrW = DataWordW + 2
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_poc_ctrl_t                      poc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stg_rbus_req_t                      rbus_req_i,
    output stg_rbus_rsp_t                      rbus_rsp_o,
    input  logic            [  Buffers-1:0] new_data_i,
    input  logic            [  Buffers-1:0] pending_i,
    input  logic            [             7:0] fifo_count_i,
    input  logic                               fifo_overflow_i,
    output logic            [       SlotW-1:0] filter_value_o,
    output logic            [       SlotW-1:0] filter_mask_o,
    output logic            [ NumChannels-1:0] filter_channels_o,
    output logic                               filter_reject_null_o,
    output stg_range_req_t                     range_req_o,
    input  logic                               range_done_i,
    input  logic                               range_ok_i,
    output stg_ibf_cmd_t                       ibf_cmd_o,
    output stg_obf_cmd_t                       obf_cmd_o,
    input  logic                               ibf_done_i,
    input  logic                               ibf_error_i,
    input  stg_obf_done_t                      obf_done_i,
    input  logic                               obf_uncorrectable_i,
    input  stg_obf_hdr_wr_t                    obf_hdr_wr_i,
    input  logic                               hram_en_i,
    input  logic                               hram_we_i,
    input  logic            [HostRamAddrW-1:0] hram_addr_i,
    input  logic            [            31:0] hram_wdata_i,
    output logic            [            31:0] hram_rdata_o,
    output logic                               ibf_refused_o,
    output logic                               obf_refused_o,
    input  stg_dyn_evt_t                       dyn_evt_i
);

  `include "stg_assert.svh"

  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_MERGE,
    BUS_CHECK,
    BUS_RESPOND
  } bus_state_e;

  // Register decode of one access
  typedef enum logic [3:0] {
    REG_NONE,
    REG_NEW_DATA,
    REG_TX_PENDING,
    REG_FIFO_STATUS,
    REG_FIFO_FILTER,
    REG_FIFO_CFG,
    REG_DYN_STATUS,
    REG_IBF_CFG,
    REG_IBF_PTR,
    REG_IBF_CMD,
    REG_IBF_STATUS,
    REG_IBF_DATA,
    REG_OBF_HEADER,
    REG_OBF_CMD,
    REG_OBF_STATUS,
    REG_OBF_DATA
  } reg_e;

  bus_state_e                      state_q;
  reg_e                            target;
  logic         [            31:0] strobe_mask;
  logic         [            31:0] read_value;
  logic                            rsp_err_q;
  logic         [            31:0] rsp_data_q;
  logic                            rsp_from_ram_q;
  logic                            accept;
  logic                            is_config;

  // Halves and their header registers
  logic                            ibf_host_q;
  logic                            ibf_busy_q;
  logic         [        BufW-1:0] ibf_last_q;
  logic                            ibf_error_q;
  logic         [            31:0] ibf_cfg_q       [2];
  logic         [            31:0] ibf_ptr_q       [2];
  logic                            obf_host_q;
  logic                            obf_busy_q;
  logic                            obf_pop_q;
  logic         [        BufW-1:0] obf_buffer_q;
  logic                            obf_empty_q;
  logic                            obf_uncorrectable_q;
  logic         [            31:0] obf_header_q    [2] [4];
  logic                            overflow_q;
  logic         [            31:0] filter_q;
  logic         [             2:0] fifo_cfg_q;
  logic         [             1:0] deferred_q;
  logic         [             1:0] muted_q;
  logic         [        BufW-1:0] deferred_buffer_q;

  // Host port of the buffer RAM
  logic                            hram_a_en;
  logic                            hram_a_we;
  logic         [HostRamAddrW-1:0] hram_a_addr;
  logic         [            31:0] hram_a_wdata;
  logic         [            31:0] hram_a_rdata;
  logic         [   DataWordW-1:0] data_index;
  logic                            ibf_cmd_write;
  logic                            ibf_needs_check;
  stg_buf_cfg_t                    ibf_cfg_host;
  stg_buf_ptr_t                    ibf_ptr_host;

  stg_ram_2p #(
      .Depth(4 * PayloadWords),
      .Width(32)
  ) u_host_ram (
      .clk_i    (clk_i),
      .a_en_i   (hram_a_en),
      .a_we_i   (hram_a_we),
      .a_addr_i (hram_a_addr),
      .a_wdata_i(hram_a_wdata),
      .a_rdata_o(hram_a_rdata),
      .b_en_i   (hram_en_i),
      .b_we_i   (hram_we_i),
      .b_addr_i (hram_addr_i),
      .b_wdata_i(hram_wdata_i),
      .b_rdata_o(hram_rdata_o)
  );

  // Decode the address
  always_comb begin
    target = REG_NONE;
    if (rbus_req_i.addr[1:0] == 2'b00) begin
      if (rbus_req_i.addr[15:8] == RegIbfData[15:8]) begin
        target = REG_IBF_DATA;
      end else if (rbus_req_i.addr[15:8] == RegObfData[15:8]) begin
        target = REG_OBF_DATA;
      end else if (rbus_req_i.addr[15:4] == RegNewData0[15:4]) begin
        target = REG_NEW_DATA;
      end else if (rbus_req_i.addr[15:4] == RegTxPending0[15:4]) begin
        target = REG_TX_PENDING;
      end else if (rbus_req_i.addr[15:4] == RegObfCfg[15:4]) begin
        target = REG_OBF_HEADER;
      end else begin
        unique case (rbus_req_i.addr)
          RegFifoStatus: target = REG_FIFO_STATUS;
          RegFifoFilter: target = REG_FIFO_FILTER;
          RegFifoCfg:    target = REG_FIFO_CFG;
          RegDynStatus:  target = REG_DYN_STATUS;
          RegIbfCfg:     target = REG_IBF_CFG;
          RegIbfPtr:     target = REG_IBF_PTR;
          RegIbfCmd:     target = REG_IBF_CMD;
          RegIbfStatus:  target = REG_IBF_STATUS;
          RegObfCmd:     target = REG_OBF_CMD;
          RegObfStatus:  target = REG_OBF_STATUS;
          default:       target = REG_NONE;
        endcase
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[b*8+:8] = {8{rbus_req_i.wstrb[b]}};
    end
  end

  assign accept     = state_q == BUS_IDLE && rbus_req_i.valid;
  assign is_config  = poc_i.state == POC_CONFIG;
  assign data_index = rbus_req_i.addr[DataWordW+1:2];

  // Fill the four status words, buffers past the configured count read 0
  localparam int unsigned StatusBits = 4 * 32;

  logic [StatusBits-1:0] new_data_all;
  logic [StatusBits-1:0] pending_all;

  assign new_data_all = StatusBits'(new_data_i);
  assign pending_all  = StatusBits'(pending_i);

  // Read values
  always_comb begin
    read_value = '0;
    unique case (target)
      REG_NEW_DATA:    read_value = new_data_all[rbus_req_i.addr[3:2]*32+:32];
      REG_TX_PENDING:  read_value = pending_all[rbus_req_i.addr[3:2]*32+:32];
      REG_FIFO_STATUS: read_value = {23'd0, overflow_q, fifo_count_i};
      REG_FIFO_FILTER: read_value = filter_q;
      REG_FIFO_CFG:    read_value = {29'd0, fifo_cfg_q};
      REG_DYN_STATUS:
      read_value = {9'd0, deferred_buffer_q, 6'd0, muted_q, 6'd0, deferred_q};
      REG_IBF_CFG:     read_value = ibf_cfg_q[ibf_host_q];
      REG_IBF_PTR:     read_value = ibf_ptr_q[ibf_host_q];
      REG_IBF_STATUS:  read_value = {15'd0, ibf_error_q, 1'b0, ibf_last_q, 7'd0, ibf_busy_q};
      REG_OBF_HEADER:  read_value = obf_header_q[obf_host_q][rbus_req_i.addr[3:2]];
      REG_OBF_STATUS:
      read_value = {15'd0, obf_uncorrectable_q, obf_empty_q, obf_buffer_q, 7'd0, obf_busy_q};
      default:         read_value = '0;
    endcase
  end

  // Host port accesses to the host halves
  always_comb begin
    hram_a_en    = 1'b0;
    hram_a_we    = 1'b0;
    hram_a_addr  = '0;
    hram_a_wdata = rbus_req_i.wdata;
    if (target == REG_IBF_DATA) begin
      hram_a_addr = {1'b0, ibf_host_q, data_index};
    end else begin
      hram_a_addr = {1'b1, obf_host_q, data_index};
    end
    if (accept && (target == REG_IBF_DATA || target == REG_OBF_DATA)) begin
      hram_a_en = 1'b1;
      hram_a_we = rbus_req_i.write && target == REG_IBF_DATA && rbus_req_i.wstrb == 4'hF;
    end else if (state_q == BUS_MERGE) begin
      hram_a_en    = 1'b1;
      hram_a_we    = 1'b1;
      hram_a_wdata = (hram_a_rdata & ~strobe_mask) | (rbus_req_i.wdata & strobe_mask);
    end
  end

  // Clear dynamic status bits written with 1 in enabled lanes
  logic dyn_status_write;
  logic [1:0] deferred_clear;
  logic [1:0] muted_clear;

  assign dyn_status_write = accept && rbus_req_i.write && target == REG_DYN_STATUS;
  assign deferred_clear = dyn_status_write && rbus_req_i.wstrb[0] ? rbus_req_i.wdata[1:0] : 2'b00;
  assign muted_clear = dyn_status_write && rbus_req_i.wstrb[1] ? rbus_req_i.wdata[9:8] : 2'b00;

  // Check the data range before an input command is accepted
  assign ibf_cfg_host    = ibf_cfg_q[ibf_host_q];
  assign ibf_ptr_host    = ibf_ptr_q[ibf_host_q];
  assign ibf_cmd_write   = rbus_req_i.write && target == REG_IBF_CMD;
  assign ibf_needs_check = rbus_req_i.wdata[8] || rbus_req_i.wdata[9];

  always_comb begin
    range_req_o            = '0;
    range_req_o.valid      = state_q == BUS_CHECK && !range_done_i;
    range_req_o.buffer     = rbus_req_i.wdata[BufW-1:0];
    range_req_o.write_cfg  = rbus_req_i.wdata[8];
    range_req_o.write_data = rbus_req_i.wdata[9];
    range_req_o.enable     = ibf_cfg_host.enable;
    range_req_o.pointer    = ibf_ptr_host.pointer;
    range_req_o.length     = ibf_ptr_host.length;
  end

  // Issue commands from the current host half, which becomes the shadow
  always_comb begin
    ibf_cmd_o = '0;
    ibf_cmd_o.valid       = ibf_cmd_write && !ibf_busy_q &&
                            ((accept && !ibf_needs_check) ||
                             (state_q == BUS_CHECK && range_done_i && range_ok_i));
    ibf_cmd_o.buffer = rbus_req_i.wdata[BufW-1:0];
    ibf_cmd_o.write_cfg = rbus_req_i.wdata[8];
    ibf_cmd_o.write_data = rbus_req_i.wdata[9];
    ibf_cmd_o.set_pending = rbus_req_i.wdata[10];
    ibf_cmd_o.half = ibf_host_q;
    ibf_cmd_o.cfg = ibf_cfg_host;
    ibf_cmd_o.ptr = ibf_ptr_host;

    obf_cmd_o = '0;
    obf_cmd_o.valid = accept && rbus_req_i.write && target == REG_OBF_CMD && !obf_busy_q;
    obf_cmd_o.buffer = rbus_req_i.wdata[BufW-1:0];
    obf_cmd_o.read_header = rbus_req_i.wdata[8];
    obf_cmd_o.read_data = rbus_req_i.wdata[9];
    obf_cmd_o.pop = rbus_req_i.wdata[10];
    obf_cmd_o.half = !obf_host_q;
  end

  assign ibf_refused_o = ibf_cmd_write &&
                         ((accept && ibf_busy_q) ||
                          (state_q == BUS_CHECK && range_done_i && !range_ok_i));
  assign obf_refused_o = accept && rbus_req_i.write && target == REG_OBF_CMD && obf_busy_q;

  // Bus sequence and register writes
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= BUS_IDLE;
      rsp_err_q      <= 1'b0;
      rsp_data_q     <= '0;
      rsp_from_ram_q <= 1'b0;
      ibf_host_q     <= 1'b0;
      ibf_busy_q     <= 1'b0;
      ibf_last_q     <= '0;
      ibf_error_q    <= 1'b0;
      ibf_cfg_q[0]   <= '0;
      ibf_cfg_q[1]   <= '0;
      ibf_ptr_q[0]   <= '0;
      ibf_ptr_q[1]   <= '0;
      obf_host_q     <= 1'b0;
      obf_busy_q     <= 1'b0;
      obf_pop_q      <= 1'b0;
      obf_buffer_q   <= '0;
      obf_empty_q    <= 1'b0;
      obf_uncorrectable_q <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        for (int w = 0; w < 4; w++) begin
          obf_header_q[h][w] <= '0;
        end
      end
      overflow_q        <= 1'b0;
      filter_q          <= '0;
      fifo_cfg_q        <= '0;
      deferred_q        <= '0;
      muted_q           <= '0;
      deferred_buffer_q <= '0;
    end else begin
      unique case (state_q)
        BUS_IDLE: begin
          if (accept) begin
            state_q <= BUS_RESPOND;
            rsp_err_q <= 1'b0;
            rsp_data_q <= read_value;
            rsp_from_ram_q <= !rbus_req_i.write &&
                              (target == REG_IBF_DATA || target == REG_OBF_DATA);
            if (target == REG_NONE) begin
              rsp_err_q <= 1'b1;
            end else if (rbus_req_i.write) begin
              rsp_data_q <= '0;
              unique case (target)
                REG_FIFO_STATUS: begin
                  if (rbus_req_i.wstrb[1] && rbus_req_i.wdata[8]) begin
                    overflow_q <= 1'b0;
                  end
                end
                REG_DYN_STATUS: ;
                REG_FIFO_FILTER: begin
                  if (is_config) begin
                    filter_q <= (filter_q & ~strobe_mask) |
                                (rbus_req_i.wdata & strobe_mask & 32'h07FF_07FF);
                  end else begin
                    rsp_err_q <= 1'b1;
                  end
                end
                REG_FIFO_CFG: begin
                  if (!is_config) begin
                    rsp_err_q <= 1'b1;
                  end else if (rbus_req_i.wstrb[0]) begin
                    fifo_cfg_q <= rbus_req_i.wdata[2:0];
                  end
                end
                REG_IBF_CFG: begin
                  ibf_cfg_q[ibf_host_q] <= (ibf_cfg_q[ibf_host_q] & ~strobe_mask) |
                                           (rbus_req_i.wdata & strobe_mask);
                end
                REG_IBF_PTR: begin
                  ibf_ptr_q[ibf_host_q] <= (ibf_ptr_q[ibf_host_q] & ~strobe_mask) |
                                           (rbus_req_i.wdata & strobe_mask);
                end
                REG_IBF_DATA: begin
                  if (rbus_req_i.wstrb != 4'hF) begin
                    state_q <= BUS_MERGE;
                  end
                end
                REG_IBF_CMD: begin
                  if (ibf_busy_q) begin
                    rsp_err_q <= 1'b1;
                  end else if (ibf_needs_check) begin
                    state_q <= BUS_CHECK;
                  end
                end
                REG_OBF_CMD: begin
                  rsp_err_q <= obf_busy_q;
                end
                default: begin
                  rsp_err_q <= 1'b1;
                end
              endcase
            end
          end
        end
        BUS_MERGE: begin
          state_q <= BUS_RESPOND;
        end
        BUS_CHECK: begin
          if (range_done_i) begin
            state_q   <= BUS_RESPOND;
            rsp_err_q <= !range_ok_i;
          end
        end
        default: begin
          state_q <= BUS_IDLE;
        end
      endcase

      // Swap the input halves on acceptance
      if (ibf_cmd_o.valid) begin
        ibf_host_q <= !ibf_host_q;
        ibf_busy_q <= 1'b1;
        ibf_last_q <= ibf_cmd_o.buffer;
      end else if (ibf_done_i) begin
        ibf_busy_q  <= 1'b0;
        ibf_error_q <= ibf_error_i;
      end

      // Swap the output halves once the shadow is full
      if (obf_cmd_o.valid) begin
        obf_busy_q <= 1'b1;
        obf_pop_q  <= obf_cmd_o.pop;
      end else if (obf_done_i.valid) begin
        obf_busy_q <= 1'b0;
        if (obf_pop_q) begin
          obf_empty_q <= obf_done_i.fifo_empty;
        end
        if (!obf_done_i.fifo_empty) begin
          obf_host_q          <= !obf_host_q;
          obf_buffer_q        <= obf_done_i.buffer;
          obf_uncorrectable_q <= obf_uncorrectable_i;
        end
      end
      if (obf_hdr_wr_i.valid) begin
        obf_header_q[!obf_host_q][obf_hdr_wr_i.index] <= obf_hdr_wr_i.data;
      end

      if (fifo_overflow_i) begin
        overflow_q <= 1'b1;
      end

      // Let new dynamic events win over a clear in the same clock
      deferred_q <= (deferred_q & ~deferred_clear) | dyn_evt_i.deferred;
      muted_q    <= (muted_q & ~muted_clear) | dyn_evt_i.muted;
      if (dyn_evt_i.deferred != '0) begin
        deferred_buffer_q <= dyn_evt_i.buffer;
      end
    end
  end

  assign rbus_rsp_o.valid     = state_q == BUS_RESPOND;
  assign rbus_rsp_o.err       = rsp_err_q;
  assign rbus_rsp_o.rdata     = rsp_from_ram_q ? hram_a_rdata : rsp_data_q;

  assign filter_value_o       = filter_q[SlotW-1:0];
  assign filter_mask_o        = filter_q[16+:SlotW];
  assign filter_channels_o    = fifo_cfg_q[1:0];
  assign filter_reject_null_o = fifo_cfg_q[2];

  // Check that the host interface holds its request until the response
  logic        waiting_q;
  logic        waiting_write_q;
  logic [15:0] waiting_addr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      waiting_q       <= 1'b0;
      waiting_write_q <= 1'b0;
      waiting_addr_q  <= '0;
    end else begin
      waiting_q       <= rbus_req_i.valid && !rbus_rsp_o.valid;
      waiting_write_q <= rbus_req_i.write;
      waiting_addr_q  <= rbus_req_i.addr;
    end
  end

  `STG_ASSERT(
      request_held,
      !waiting_q || (rbus_req_i.valid && rbus_req_i.addr == waiting_addr_q && rbus_req_i.write == waiting_write_q))
  `STG_ASSERT(input_done_when_busy, !ibf_done_i || ibf_busy_q)
  `STG_ASSERT(input_error_with_done, !ibf_error_i || ibf_done_i)
  `STG_ASSERT(output_uncorrectable_with_done, !obf_uncorrectable_i || obf_done_i.valid)
  `STG_ASSERT(output_done_when_busy, !obf_done_i.valid || obf_busy_q)

endmodule
