module sbr_rx_fifo
  import sbr_pkg::*;
#(
    parameter int unsigned DEPTH = BUF_DEPTH
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_push,
    input  flit_t                i_push_flit,
    input  logic                 i_abort,
    output logic                 o_full,
    output flit_t                o_flit,
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic  [CREDIT_W-1:0] o_count,
    output logic                 o_slot_freed
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_SLOT) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PTR_W-1:0] retreat(logic [PTR_W-1:0] ptr);
    return (ptr == '0) ? LAST_SLOT : ptr - 1'b1;
  endfunction

  // flit storage is not reset, it is never read before it is written
  flit_t                mem_r       [DEPTH];
  logic  [   PTR_W-1:0] write_ptr_r;
  logic  [   PTR_W-1:0] read_ptr_r;
  logic  [CREDIT_W-1:0] count_r;
  logic  [CREDIT_W-1:0] count_nxt;
  logic                 pending_r;

  logic                 read;
  logic                 read_entry;
  logic                 retag;
  logic                 write;
  logic  [   PTR_W-1:0] write_slot;
  flit_t                write_flit;

  assign o_full = (count_r == FULL_COUNT);
  // nothing is offered while in reset, where the count may still be stale
  assign o_valid = i_rst_n && (pending_r || (count_r != '0));
  assign o_count = count_r;

  // the pending bad end is always older than any stored entry
  assign o_flit = pending_r ? FLIT_CUT_END : mem_r[read_ptr_r];

  assign read = o_valid && i_ready;
  assign read_entry = read && !pending_r;
  assign o_slot_freed = read_entry;

  assign count_nxt = count_r + CREDIT_W'(i_push) - CREDIT_W'(read_entry);

  // an abort retags the newest entry that is still unread after this cycle,
  // and falls back to the pending flag when none is left (including the
  // last entry leaving in the same cycle)
  assign retag = i_abort && (count_nxt != '0);
  assign write = i_push || retag;
  assign write_slot = i_push ? write_ptr_r : retreat(write_ptr_r);
  assign write_flit = retag ? FLIT_CUT_END : i_push_flit;

  always_ff @(posedge i_clk) begin
    if (write) begin
      mem_r[write_slot] <= write_flit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
      pending_r   <= 1'b0;
    end else begin
      count_r <= count_nxt;
      if (i_push) begin
        write_ptr_r <= advance(write_ptr_r);
      end
      if (read_entry) begin
        read_ptr_r <= advance(read_ptr_r);
      end
      if (i_abort && count_nxt == '0) begin
        pending_r <= 1'b1;
      end else if (read && pending_r) begin
        pending_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && DEPTH < 2 ** CREDIT_W)
    else $error("depth does not fit the count");
  end

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);

  // only an abort may change the head entry while it waits
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_abort |=> $stable(
      o_flit
  ));

  // an abort always has an open packet entry or an empty buffer to mark
  a_abort_has_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |-> !(pending_r && count_r == '0 && !i_push));

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == FULL_COUNT) |-> write_ptr_r == read_ptr_r);

  a_freed_on_entry_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_freed |-> read && !pending_r && count_r != '0);
`endif

endmodule
