module fv_regs_sva
  import sbr_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 8
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_pkt_req,
    input logic                                    i_apb_req,
    input logic                                    i_link_event,
    input logic        [          IRQ_W-1:0]       i_irq_events,
    input logic                                    i_record_load,
    input logic                                    o_up_stop_req,
    input logic                                    o_dn_stop_req,
    input logic                                    o_counters_clear,
    input logic                                    o_boot_reload,
    input logic                                    o_start_run,
    input logic                                    o_bg_solid,
    input logic                                    o_bg_checker,
    input logic        [    BOOT_WDOG_W-1:0]       o_wdog_exp,
    input logic        [                3:0]       o_march_len,
    input march_elem_t [MARCH_MAX_ELEMS-1:0]       o_march,
    input logic        [       NUM_MEMS-1:0][ 2:0] o_record_state,
    input logic        [       NUM_MEMS-1:0][15:0] o_record_row,
    input logic        [          IRQ_W-1:0]       irq_status_r,
    input logic        [          IRQ_W-1:0]       irq_enable_r
);

  logic writer;

  assign writer = i_pkt_req || i_apb_req || i_link_event || i_irq_events != '0 || i_record_load;

  // the register file's part of a_bad_regs: with no access, event or record
  // load, no stored field changes and no pulse follows
  // i_rst_n heads each antecedent that spans edges, because disable iff can
  // already see a reset released by its last edge as high there
  a_regs_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !writer |=> $stable(
      {o_up_stop_req, o_dn_stop_req, o_boot_reload, o_bg_solid, o_bg_checker, o_wdog_exp}
  ) && $stable(
      {o_march_len, o_march, o_record_state, o_record_row, irq_status_r, irq_enable_r}
  ) && !o_counters_clear && !o_start_run);

endmodule
