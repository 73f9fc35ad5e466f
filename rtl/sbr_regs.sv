module sbr_regs
  import sbr_pkg::*;
#(
    parameter logic [3:0] HUB_ID = 0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_pkt_req,
    input  logic             i_pkt_write,
    input  reg_addr_t        i_pkt_addr,
    input  logic      [31:0] i_pkt_wdata,
    output logic             o_pkt_done,
    output logic      [31:0] o_pkt_rdata,
    output rsp_code_e        o_pkt_status,

    input  logic             i_apb_req,
    input  logic             i_apb_write,
    input  reg_addr_t        i_apb_addr,
    input  logic      [31:0] i_apb_wdata,
    output logic             o_apb_done,
    output logic      [31:0] o_apb_rdata,
    output logic             o_apb_error,

    input link_state_t    i_up_state,
    input link_state_t    i_dn_state,
    input link_counters_t i_up_counters,
    input link_counters_t i_dn_counters,
    input logic           i_link_event,

    input seq_t i_seq_expected,
    input logic i_seq_replay_valid,

    input logic [IRQ_W-1:0] i_irq_events,
    input logic             i_seq_running,
    input logic [     15:0] i_seq_status,

    input logic [NUM_MEMS-1:0][ 2:0] i_live_state,
    input logic [NUM_MEMS-1:0]       i_live_timeout,
    input logic [NUM_MEMS-1:0][15:0] i_live_row,

    output logic                                    o_up_stop_req,
    output logic                                    o_dn_stop_req,
    output logic                                    o_counters_clear,
    output logic                                    o_boot_reload,
    output logic                                    o_start_run,
    output logic                                    o_bg_solid,
    output logic                                    o_bg_checker,
    output logic        [    BOOT_WDOG_W-1:0]       o_wdog_exp,
    output logic        [                3:0]       o_march_len,
    output march_elem_t [MARCH_MAX_ELEMS-1:0]       o_march,
    output logic        [       NUM_MEMS-1:0][ 2:0] o_record_state,
    output logic        [       NUM_MEMS-1:0][15:0] o_record_row,

    input logic                      i_record_load,
    input logic [NUM_MEMS-1:0][ 2:0] i_record_state,
    input logic [NUM_MEMS-1:0][15:0] i_record_row,

    output logic o_irq
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned ELEM_INDEX_W = 3;
  localparam int unsigned MEM_SEL_W = (NUM_MEMS > 1) ? $clog2(NUM_MEMS) : 1;

  typedef enum logic [1:0] {
    RESULT_OK       = 2'd0,
    RESULT_BAD_ADDR = 2'd1,
    RESULT_REFUSED  = 2'd2
  } result_e;

  localparam logic [31:0] ID_VALUE = id_word(HUB_ID);
  localparam logic [31:0] PARAM_VALUE = param_word(
      5'(NUM_MEMS), 5'(ADDR_W), 3'(MEM_COL_BITS), 7'(NUM_SEGS)
  );

  // access port, packet side first
  logic             access;
  logic             access_write;
  reg_addr_t        access_addr;
  logic      [31:0] access_wdata;
  logic             apb_grant;

  assign apb_grant    = i_apb_req && !i_pkt_req;
  assign access       = i_pkt_req || i_apb_req;
  assign access_write = i_pkt_req ? i_pkt_write : i_apb_write;
  assign access_addr  = i_pkt_req ? i_pkt_addr : i_apb_addr;
  assign access_wdata = i_pkt_req ? i_pkt_wdata : i_apb_wdata;

  // address decode
  logic [MEM_INDEX_W-1:0] mem_index;
  logic [MEM_SEL_W-1:0] mem_sel;
  logic [ELEM_INDEX_W-1:0] elem_index;
  logic hit_live;
  logic hit_record;
  logic hit_elem;

  assign mem_index = access_addr[MEM_INDEX_W-1:0];
  assign mem_sel = mem_index[MEM_SEL_W-1:0];
  assign elem_index = access_addr[ELEM_INDEX_W-1:0];
  assign hit_live = (access_addr[REG_ADDR_W-1:MEM_INDEX_W] == REG_LIVE0[REG_ADDR_W-1:MEM_INDEX_W])
      && (32'(mem_index) < NUM_MEMS);
  assign hit_record = (access_addr[REG_ADDR_W-1:MEM_INDEX_W] == REG_RECORD0[REG_ADDR_W-1:MEM_INDEX_W])
      && (32'(mem_index) < NUM_MEMS);
  assign hit_elem = access_addr[REG_ADDR_W-1:ELEM_INDEX_W] == REG_MARCH_ELEM0[REG_ADDR_W-1:ELEM_INDEX_W];

  // storage
  logic up_stop_r;
  logic dn_stop_r;
  logic clear_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic boot_mode_r;
  logic start_r;
  logic bg_solid_r;
  logic bg_checker_r;
  logic [BOOT_WDOG_W-1:0] wdog_exp_r;
  logic [3:0] march_len_r;
  march_elem_t [MARCH_MAX_ELEMS-1:0] march_r;
  logic [NUM_MEMS-1:0][2:0] record_state_r;
  logic [NUM_MEMS-1:0][ROW_W-1:0] record_row_r;

  // read mux
  logic [31:0] read_data;
  logic read_hit;
  logic write_hit;

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    write_hit = 1'b0;
    if (hit_live) begin
      read_data[2:0]   = i_live_state[mem_sel];
      read_data[4]     = i_live_timeout[mem_sel];
      read_data[31:16] = i_live_row[mem_sel];
    end else if (hit_record) begin
      read_data[2:0]   = record_state_r[mem_sel];
      read_data[31:16] = 16'(record_row_r[mem_sel]);
      write_hit        = 1'b1;
    end else if (hit_elem) begin
      read_data[MARCH_ELEM_W-1:0] = march_r[elem_index];
      write_hit                   = 1'b1;
    end else begin
      unique case (access_addr)
        REG_ID:         read_data = ID_VALUE;
        REG_PARAM:      read_data = PARAM_VALUE;
        REG_LINK_CTRL: begin
          read_data[LINK_CTRL_UP_STOP] = up_stop_r;
          read_data[LINK_CTRL_DN_STOP] = dn_stop_r;
          write_hit                    = 1'b1;
        end
        REG_LINK_STATUS: begin
          read_data[0]     = i_up_state.rx_locked;
          read_data[1]     = i_up_state.tx_up;
          read_data[4:2]   = i_up_state.credits;
          read_data[8]     = i_dn_state.rx_locked;
          read_data[9]     = i_dn_state.tx_up;
          read_data[12:10] = i_dn_state.credits;
        end
        REG_UP_ERRORS:  read_data[23:0] = i_up_counters;
        REG_DN_ERRORS:  read_data[23:0] = i_dn_counters;
        REG_SEQ_STATE:  read_data[8:0] = {i_seq_replay_valid, i_seq_expected};
        REG_IRQ_STATUS: begin
          read_data[IRQ_W-1:0] = irq_status_r;
          write_hit            = 1'b1;
        end
        REG_IRQ_ENABLE: begin
          read_data[IRQ_W-1:0] = irq_enable_r;
          write_hit            = 1'b1;
        end
        REG_BOOT_CTRL: begin
          read_data[BOOT_MODE_BIT] = boot_mode_r;
          read_data[BOOT_BG_SOLID_BIT] = bg_solid_r;
          read_data[BOOT_BG_CHECKER_BIT] = bg_checker_r;
          read_data[BOOT_WDOG_LSB+:BOOT_WDOG_W] = wdog_exp_r;
          write_hit = 1'b1;
        end
        REG_SEQ_STATUS: read_data[15:0] = i_seq_status;
        REG_MARCH_LEN: begin
          read_data[3:0] = march_len_r;
          write_hit      = 1'b1;
        end
        default:        read_hit = 1'b0;
      endcase
    end
  end

  // write strobes
  logic    write_ok;
  logic    config_refused;
  result_e result;

  // configuration is frozen while the sequencer runs, the record also in its write cycle
  assign config_refused = ((hit_record || hit_elem || access_addr == REG_MARCH_LEN
      || access_addr == REG_BOOT_CTRL) && i_seq_running) || (hit_record && i_record_load);

  always_comb begin
    if (access_write) begin
      if (!write_hit) result = RESULT_BAD_ADDR;
      else if (config_refused) result = RESULT_REFUSED;
      else result = RESULT_OK;
    end else begin
      result = read_hit ? RESULT_OK : RESULT_BAD_ADDR;
    end
  end

  assign write_ok = access && access_write && (result == RESULT_OK);

  // results, registered
  logic pkt_done_r;
  logic apb_done_r;
  logic [31:0] rdata_r;
  result_e result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_done_r <= 1'b0;
      apb_done_r <= 1'b0;
      rdata_r    <= '0;
      result_r   <= RESULT_OK;
    end else begin
      pkt_done_r <= i_pkt_req;
      apb_done_r <= apb_grant;
      if (access) begin
        rdata_r  <= access_write ? '0 : read_data;
        result_r <= result;
      end
    end
  end

  assign o_pkt_done  = pkt_done_r;
  assign o_apb_done  = apb_done_r;
  assign o_pkt_rdata = rdata_r;
  assign o_apb_rdata = rdata_r;
  assign o_apb_error = result_r != RESULT_OK;

  always_comb begin
    unique case (result_r)
      RESULT_BAD_ADDR: o_pkt_status = RSP_BAD_ADDR;
      RESULT_REFUSED: o_pkt_status = RSP_REFUSED;
      default: o_pkt_status = RSP_OK;
    endcase
  end

  // control registers
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_events = i_irq_events | (IRQ_W'(i_link_event) << IRQ_LINK);
  assign irq_clear  = (write_ok && access_addr == REG_IRQ_STATUS) ? access_wdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_stop_r    <= 1'b0;
      dn_stop_r    <= 1'b0;
      clear_r      <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      boot_mode_r  <= 1'b0;
      start_r      <= 1'b0;
      bg_solid_r   <= 1'b1;
      bg_checker_r <= 1'b0;
      wdog_exp_r   <= BOOT_WDOG_RESET;
      march_len_r  <= 4'(MARCH_C_MINUS_LEN);
    end else begin
      clear_r      <= write_ok && access_addr == REG_LINK_CTRL && access_wdata[LINK_CTRL_CLEAR];
      start_r      <= write_ok && access_addr == REG_BOOT_CTRL && access_wdata[BOOT_START_BIT];
      // an event wins over a clear of the same bit
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_events;
      if (write_ok) begin
        unique case (access_addr)
          REG_LINK_CTRL: begin
            up_stop_r <= access_wdata[LINK_CTRL_UP_STOP];
            dn_stop_r <= access_wdata[LINK_CTRL_DN_STOP];
          end
          REG_IRQ_ENABLE: irq_enable_r <= access_wdata[IRQ_W-1:0];
          REG_BOOT_CTRL: begin
            boot_mode_r  <= access_wdata[BOOT_MODE_BIT];
            bg_solid_r   <= access_wdata[BOOT_BG_SOLID_BIT];
            bg_checker_r <= access_wdata[BOOT_BG_CHECKER_BIT];
            wdog_exp_r   <= access_wdata[BOOT_WDOG_LSB+:BOOT_WDOG_W];
          end
          REG_MARCH_LEN: march_len_r <= access_wdata[3:0];
          default: ;
        endcase
      end
    end
  end

  // march program
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      march_r <= MARCH_C_MINUS;
    end else if (write_ok && hit_elem) begin
      march_r[elem_index] <= access_wdata[MARCH_ELEM_W-1:0];
    end
  end

  // repair record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_state_r <= '0;
      record_row_r   <= '0;
    end else if (i_record_load) begin
      for (int i = 0; i < int'(NUM_MEMS); i++) begin
        record_state_r[i] <= i_record_state[i];
        record_row_r[i]   <= i_record_row[i][ROW_W-1:0];
      end
    end else if (write_ok && hit_record) begin
      record_state_r[mem_sel] <= access_wdata[2:0];
      record_row_r[mem_sel]   <= access_wdata[16+:ROW_W];
    end
  end

  // outputs
  assign o_up_stop_req    = up_stop_r;
  assign o_dn_stop_req    = dn_stop_r;
  assign o_counters_clear = clear_r;
  assign o_boot_reload    = boot_mode_r;
  assign o_start_run      = start_r;
  assign o_bg_solid       = bg_solid_r;
  assign o_bg_checker     = bg_checker_r;
  assign o_wdog_exp       = wdog_exp_r;
  assign o_march_len      = march_len_r;
  assign o_march          = march_r;
  assign o_irq            = |(irq_status_r & irq_enable_r);

  always_comb begin
    for (int i = 0; i < int'(NUM_MEMS); i++) begin
      o_record_state[i] = record_state_r[i];
      o_record_row[i]   = 16'(record_row_r[i]);
    end
  end

`ifndef SYNTHESIS
  // a request returns exactly one cycle later
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  assert_pkt_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_pkt_req |=> o_pkt_done);

  assert_pkt_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pkt_done |-> $past(i_pkt_req));

  assert_apb_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && apb_grant |=> o_apb_done);

  assert_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_done |-> !o_pkt_done);

  // the apb side drops its request while its answer is out, and keeps a waiting one
  assume_apb_drop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_done |-> !i_apb_req);

  assume_apb_wait :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_apb_req && i_pkt_req |=> i_apb_req && $stable(
      i_apb_addr
  ) && $stable(
      i_apb_write
  ));

  assert_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  assert_refused_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok |-> !config_refused);
`endif

endmodule
