module sbr_bist
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2 ** ADDR_W},
    parameter int unsigned MEM_COL_BITS = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  logic        [           NUM_MEMS-1:0]       i_group,
    input  logic        [           NUM_MEMS-1:0]       i_drop,
    input  logic                                        i_stop,
    input  logic        [                    3:0]       i_march_len,
    input  march_elem_t [    MARCH_MAX_ELEMS-1:0]       i_march,
    input  logic                                        i_bg_solid,
    input  logic                                        i_bg_checker,
    output logic                                        o_busy,
    output logic                                        o_done,
    output logic                                        o_fail,
    output logic        [        MEM_INDEX_W-1:0]       o_fail_mem,
    output logic        [ADDR_W-MEM_COL_BITS-1:0]       o_fail_row,
    output logic        [             ADDR_W-1:0]       o_tb_addr,
    output logic        [                   31:0]       o_tb_wdata,
    output logic                                        o_tb_we,
    output logic        [           NUM_MEMS-1:0]       o_tb_sel,
    input  logic        [           NUM_MEMS-1:0][31:0] i_tb_rdata
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned LANE_W = (NUM_MEMS > 1) ? $clog2(NUM_MEMS) : 1;
  localparam int unsigned ELEM_W = $clog2(MARCH_MAX_ELEMS);
  localparam int unsigned OP_W = $clog2(MARCH_MAX_OPS);
  localparam int unsigned PATTERN_W = 2;
  localparam int unsigned PROGRAM_LEN_W = 4;
  localparam logic [PROGRAM_LEN_W-1:0] MAX_LEN = PROGRAM_LEN_W'(MARCH_MAX_ELEMS);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_LOAD  = 2'd1,
    ST_RUN   = 2'd2,
    ST_DRAIN = 2'd3
  } state_e;

  // every background repeats with a period of two bits, so a data word is
  // carried as its low two bits and replicated where it is used
  typedef logic [PATTERN_W-1:0] pattern_t;

  function automatic pattern_t data_pattern(logic checkerboard, logic odd_row, logic invert);
    pattern_t background;
    background = checkerboard ? (odd_row ? BG_CHECKER_ODD[PATTERN_W-1:0] :
        BG_CHECKER_EVEN[PATTERN_W-1:0]) : BG_SOLID[PATTERN_W-1:0];
    return background ^ {PATTERN_W{invert}};
  endfunction

  state_e                        state_r;
  state_e                        state_nxt;
  logic      [     NUM_MEMS-1:0] active_r;
  logic      [     NUM_MEMS-1:0] active_live;
  logic                          checker_r;
  logic                          checker_nxt;
  logic      [       ELEM_W-1:0] elem_r;
  logic      [       ELEM_W-1:0] elem_nxt;
  logic      [         OP_W-1:0] op_r;
  logic      [         OP_W-1:0] op_nxt;
  logic      [       ADDR_W-1:0] addr_r;
  logic      [       ADDR_W-1:0] addr_nxt;

  // test bus
  logic                          bus_valid_r;
  logic                          bus_valid_nxt;
  logic                          we_r;
  logic      [     NUM_MEMS-1:0] sel_r;
  logic      [     NUM_MEMS-1:0] sel_nxt;
  pattern_t                      bus_pattern_r;

  // program decode
  logic      [PROGRAM_LEN_W-1:0] program_len;
  logic      [       ELEM_W-1:0] last_elem;
  logic                          elem_down;
  logic      [         OP_W-1:0] elem_last_op;
  march_op_t                     op_next;
  logic                          address_last;
  logic                          finish;
  logic                          bus_read;

  // address range of the largest active instance
  logic      [     NUM_MEMS-1:0] largest;
  logic      [       ADDR_W-1:0] top;
  logic      [     NUM_MEMS-1:0] fits_nxt;

  // compare lanes
  logic      [     NUM_MEMS-1:0] pending_r;
  logic      [     NUM_MEMS-1:0] pending_nxt;
  logic      [     NUM_MEMS-1:0] pending_after;
  logic                          read_ok;
  logic      [     NUM_MEMS-1:0] lane_onehot;
  logic      [       LANE_W-1:0] lane;
  logic      [       FLIT_W-1:0] lane_data;
  logic      [        ROW_W-1:0] read_row_r;
  pattern_t                      read_pattern_r;
  logic                          capture_valid_r;
  logic      [       FLIT_W-1:0] capture_data_r;
  logic      [       LANE_W-1:0] capture_lane_r;
  logic      [        ROW_W-1:0] capture_row_r;
  pattern_t                      capture_pattern_r;

  // program length and element decode
  assign program_len  = (i_march_len > MAX_LEN) ? MAX_LEN : i_march_len;
  assign last_elem    = ELEM_W'(program_len - PROGRAM_LEN_W'(1));
  assign elem_down    = i_march[elem_r].down;
  assign elem_last_op = i_march[elem_r].last_op;
  assign active_live  = active_r & ~i_drop;

  always_comb begin
    largest = '0;
    for (int i = 0; i < NUM_MEMS; i++) begin
      largest[i] = active_r[i];
      for (int j = 0; j < NUM_MEMS; j++) begin
        if (MEM_WORDS[j] > MEM_WORDS[i] || (MEM_WORDS[j] == MEM_WORDS[i] && j < i)) begin
          largest[i] = largest[i] && !active_r[j];
        end
      end
    end
  end

  always_comb begin
    top = '0;
    for (int i = 0; i < NUM_MEMS; i++) begin
      if (largest[i]) begin
        top = top | ADDR_W'(MEM_WORDS[i] - 1);
      end
    end
  end

  // the range may shrink under a running element when its largest
  // instance is dropped, so ascending ends at or above the top
  assign address_last = elem_down ? (addr_r == '0) : (addr_r >= top);

  // next operation
  always_comb begin
    elem_nxt    = elem_r;
    op_nxt      = op_r;
    addr_nxt    = addr_r;
    checker_nxt = checker_r;
    finish      = 1'b0;

    if (state_r == ST_LOAD) begin
      elem_nxt = '0;
      op_nxt   = '0;
      addr_nxt = i_march[0].down ? top : '0;
      finish   = (program_len == '0);
    end else if (state_r == ST_RUN && bus_valid_r) begin
      if (op_r != elem_last_op) begin
        op_nxt = op_r + OP_W'(1);
      end else begin
        op_nxt = '0;
        if (!address_last) begin
          addr_nxt = elem_down ? addr_r - ADDR_W'(1) : addr_r + ADDR_W'(1);
        end else if (elem_r != last_elem) begin
          elem_nxt = elem_r + ELEM_W'(1);
          addr_nxt = i_march[elem_r+ELEM_W'(1)].down ? top : '0;
        end else if (!checker_r && i_bg_checker) begin
          checker_nxt = 1'b1;
          elem_nxt    = '0;
          addr_nxt    = i_march[0].down ? top : '0;
        end else begin
          finish = 1'b1;
        end
      end
    end
  end

  assign op_next = i_march[elem_nxt].ops[op_nxt];

  // read issue
  // A read goes out only once the lanes of the read before it have been
  // captured, or are being captured in this cycle, because the new data
  // replaces the held data from the cycle after the read.
  assign bus_read = bus_valid_r && !we_r;
  assign pending_after = bus_read ? sel_r : (pending_r & (pending_r - NUM_MEMS'(1)));
  assign read_ok = (pending_after & (pending_after - NUM_MEMS'(1))) == '0;
  assign bus_valid_nxt = (state_r inside {ST_LOAD, ST_RUN}) && !finish && !i_stop &&
      (op_next.write || read_ok);

  always_comb begin
    for (int i = 0; i < NUM_MEMS; i++) begin
      fits_nxt[i] = {1'b0, addr_nxt} < (ADDR_W + 1)'(MEM_WORDS[i]);
    end
  end

  assign sel_nxt = bus_valid_nxt ? (active_live & fits_nxt) : '0;

  // sequencing
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_LOAD;
        end
      end
      ST_LOAD, ST_RUN: begin
        state_nxt = finish ? ST_DRAIN : ST_RUN;
      end
      ST_DRAIN: begin
        if (pending_r == '0 && !capture_valid_r) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
    if (i_stop) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      active_r      <= '0;
      checker_r     <= 1'b0;
      elem_r        <= '0;
      op_r          <= '0;
      addr_r        <= '0;
      bus_valid_r   <= 1'b0;
      we_r          <= 1'b0;
      sel_r         <= '0;
      bus_pattern_r <= '0;
    end else begin
      state_r     <= state_nxt;
      bus_valid_r <= bus_valid_nxt;
      sel_r       <= sel_nxt;

      if (state_r == ST_IDLE) begin
        if (i_start) begin
          active_r  <= i_group;
          checker_r <= !i_bg_solid && i_bg_checker;
        end
      end else begin
        active_r  <= active_live;
        checker_r <= checker_nxt;
        elem_r    <= elem_nxt;
        op_r      <= op_nxt;
        addr_r    <= addr_nxt;
      end

      if (bus_valid_nxt) begin
        we_r          <= op_next.write;
        bus_pattern_r <= data_pattern(checker_nxt, addr_nxt[MEM_COL_BITS], op_next.invert);
      end
    end
  end

  assign o_busy      = state_r != ST_IDLE;
  assign o_done      = state_r == ST_DRAIN && pending_r == '0 && !capture_valid_r;
  assign o_tb_addr   = addr_r;
  assign o_tb_we     = we_r;
  assign o_tb_sel    = sel_r;
  assign o_tb_wdata  = {(FLIT_W / PATTERN_W) {bus_pattern_r}};

  // lane capture
  assign pending_nxt = i_stop ? '0 : pending_after;
  assign lane_onehot = pending_r & (~pending_r + NUM_MEMS'(1));

  always_comb begin
    lane      = '0;
    lane_data = '0;
    for (int i = 0; i < NUM_MEMS; i++) begin
      if (lane_onehot[i]) begin
        lane = lane | LANE_W'(i);
      end
      lane_data = lane_data | ({FLIT_W{lane_onehot[i]}} & i_tb_rdata[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      capture_valid_r <= 1'b0;
      capture_lane_r <= '0;
      capture_row_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      capture_valid_r <= !i_stop && pending_r != '0;
      if (pending_r != '0) begin
        capture_lane_r <= lane;
        capture_row_r  <= read_row_r;
      end
    end
  end

  // datapath, qualified by the valid bits
  always_ff @(posedge i_clk) begin
    if (bus_read) begin
      read_row_r     <= addr_r[ADDR_W-1:MEM_COL_BITS];
      read_pattern_r <= bus_pattern_r;
    end
    if (pending_r != '0) begin
      capture_data_r    <= lane_data;
      capture_pattern_r <= read_pattern_r;
    end
  end

  // comparator
  assign o_fail = capture_valid_r && (capture_data_r != {(FLIT_W / PATTERN_W) {capture_pattern_r}});
  assign o_fail_mem = MEM_INDEX_W'(capture_lane_r);
  assign o_fail_row = capture_row_r;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_MEMS >= 1 && NUM_MEMS <= MAX_MEMS)
    else $error("NUM_MEMS must be 1 to %0d", MAX_MEMS);
    assert (MEM_COL_BITS < ADDR_W)
    else $error("a row must be smaller than the address space");
    assert (BG_SOLID == {(FLIT_W / PATTERN_W) {BG_SOLID[PATTERN_W-1:0]}} &&
            BG_CHECKER_EVEN == {(FLIT_W / PATTERN_W) {BG_CHECKER_EVEN[PATTERN_W-1:0]}} &&
            BG_CHECKER_ODD == {(FLIT_W / PATTERN_W) {BG_CHECKER_ODD[PATTERN_W-1:0]}})
    else $error("backgrounds must repeat every two bits");
    for (int i = 0; i < NUM_MEMS; i++) begin
      assert (MEM_WORDS[i] >= 1 && MEM_WORDS[i] <= 2 ** ADDR_W)
      else $error("MEM_WORDS[%0d] out of range", i);
    end
  end

  for (genvar i = 0; i < NUM_MEMS; i++) begin : g_lane_checks
    a_select_in_group_and_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tb_sel[i] |-> active_r[i] && {1'b0, o_tb_addr} < (ADDR_W + 1)'(MEM_WORDS[i]));
  end

  a_no_select_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> o_tb_sel == '0);

  a_no_select_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |=> o_tb_sel == '0 && !o_busy);

  a_no_done_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |=> !o_done);

  a_one_lane_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_onehot));

  a_fail_from_a_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail |-> capture_valid_r);

  a_read_after_last_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_read |-> $onehot0(pending_r));

  a_selects_only_in_bus_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_sel != '0 |-> bus_valid_r);

  a_drain_after_last_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN && state_nxt == ST_DRAIN |->
      elem_r == last_elem && op_r == elem_last_op && address_last &&
      (checker_r || !i_bg_checker));

  a_done_after_last_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> state_r == ST_DRAIN && !bus_valid_r && pending_r == '0 && !capture_valid_r);
`endif

endmodule
