module tb_engine
  import sbr_pkg::*;
#(
    parameter logic [3:0] HUB_ID = 4'h9,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned NUM_SEGS = 32,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_COL_BITS = 2
);

  localparam int unsigned ROW_W = ADDR_W - MEM_COL_BITS;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RANDOM_PACKETS = 4000;

  localparam int unsigned RES_OK = 0;
  localparam int unsigned RES_BAD_ADDR = 1;
  localparam int unsigned RES_REFUSED = 2;

  localparam time HALF_PERIOD = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = !clk;

  // reset options
  int unsigned shortest_reset = 1;
  int unsigned longest_reset = 3;
  bit reset_at_edge = 0;

  // command stream
  flit_t cmd_flit;
  logic cmd_valid;
  logic cmd_ready;
  logic cmd_no_route;

  // response stream
  flit_t rsp_flit;
  logic rsp_valid;
  logic rsp_ready;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // between the units
  logic pkt_req;
  logic pkt_write;
  reg_addr_t pkt_addr;
  logic [31:0] pkt_wdata;
  logic pkt_done;
  logic [31:0] pkt_rdata;
  rsp_code_e pkt_status;
  logic apb_req;
  logic apb_write;
  reg_addr_t apb_addr;
  logic [31:0] apb_wdata;
  logic apb_done;
  logic [31:0] apb_rdata;
  logic apb_error;
  seq_t seq_expected;
  logic seq_replay_valid;
  logic req_valid;
  logic req_ready;
  logic req_word_ready;
  rsp_code_e req_code;
  logic [LEN_W-1:0] req_length;
  seq_t req_seq;
  logic [ARG_W-1:0] req_detail;
  logic [FLIT_W-1:0] req_word;

  // hardware side of the register file
  link_state_t up_state;
  link_state_t dn_state;
  link_counters_t up_counters;
  link_counters_t dn_counters;
  logic link_event;
  logic [IRQ_W-1:0] irq_events;
  logic seq_running;
  logic [15:0] seq_status;
  logic [NUM_MEMS-1:0][2:0] live_state;
  logic [NUM_MEMS-1:0] live_timeout;
  logic [NUM_MEMS-1:0][15:0] live_row;
  logic record_load;
  logic [NUM_MEMS-1:0][2:0] record_state_in;
  logic [NUM_MEMS-1:0][15:0] record_row_in;

  logic up_stop_req;
  logic dn_stop_req;
  logic counters_clear;
  logic boot_reload;
  logic start_run;
  logic bg_solid;
  logic bg_checker;
  logic [BOOT_WDOG_W-1:0] wdog_exp;
  logic [3:0] march_len;
  march_elem_t [MARCH_MAX_ELEMS-1:0] march;
  logic [NUM_MEMS-1:0][2:0] record_state;
  logic [NUM_MEMS-1:0][15:0] record_row;
  logic irq;

  // shift path
  localparam int unsigned SEG_LEN = MAX_SHIFT_BITS;

  logic pwr_good;
  logic stop;
  logic rsp_bank;
  logic [ARG_CHUNK_W-1:0] rsp_chunk;
  logic [NUM_BANKS-1:0] read_pending;
  logic cmd_stage_req;
  logic cmd_stage_we;
  logic cmd_stage_bank;
  logic [STAGE_ADDR_W-1:0] cmd_stage_addr;
  logic [FLIT_W-1:0] cmd_stage_wdata;
  logic cmd_stage_grant;
  logic shift_stage_req;
  logic shift_stage_we;
  logic [STAGE_ADDR_W-1:0] shift_stage_addr;
  logic [FLIT_W-1:0] shift_stage_wdata;
  logic shift_stage_grant;
  logic resp_stage_req;
  logic resp_stage_bank;
  logic [STAGE_ADDR_W-1:0] resp_stage_addr;
  logic resp_stage_grant;
  logic [NUM_BANKS-1:0][FLIT_W-1:0] stage_rdata;
  logic commit_start;
  logic commit_bank;
  logic [ARG_SEG_W-1:0] commit_seg;
  logic [SHIFT_LEN_W-1:0] commit_length;
  logic commit_capture;
  logic commit_busy;
  logic commit_active_bank;
  logic [ARG_CHUNK_W-1:0] commit_last_chunk;
  logic commit_done;
  logic commit_abort;
  logic [NUM_SEGS-1:0] seg_sel;
  logic seg_capture;
  logic seg_shift;
  logic seg_update;
  logic seg_tdi;
  logic [NUM_SEGS-1:0] seg_tdo;
  logic [NUM_SEGS-1:0] seg_busy;

  sbr_iae_cmd #(
      .NUM_SEGS(NUM_SEGS)
  ) u_cmd (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cmd_flit        (cmd_flit),
      .i_cmd_valid       (cmd_valid),
      .o_cmd_ready       (cmd_ready),
      .i_cmd_no_route    (cmd_no_route),
      .o_pkt_req         (pkt_req),
      .o_pkt_write       (pkt_write),
      .o_pkt_addr        (pkt_addr),
      .o_pkt_wdata       (pkt_wdata),
      .i_pkt_done        (pkt_done),
      .i_pkt_rdata       (pkt_rdata),
      .i_pkt_status      (pkt_status),
      .o_seq_expected    (seq_expected),
      .o_seq_replay_valid(seq_replay_valid),
      .o_rsp_valid       (req_valid),
      .i_rsp_ready       (req_ready),
      .i_rsp_word_ready  (req_word_ready),
      .o_rsp_code        (req_code),
      .o_rsp_length      (req_length),
      .o_rsp_seq         (req_seq),
      .o_rsp_detail      (req_detail),
      .o_rsp_word        (req_word),
      .o_rsp_bank        (rsp_bank),
      .o_rsp_chunk       (rsp_chunk),
      .i_pwr_good        (pwr_good),
      .i_seg_busy        (seg_busy),
      .o_stage_req       (cmd_stage_req),
      .o_stage_we        (cmd_stage_we),
      .o_stage_bank      (cmd_stage_bank),
      .o_stage_addr      (cmd_stage_addr),
      .o_stage_wdata     (cmd_stage_wdata),
      .i_stage_grant     (cmd_stage_grant),
      .i_stage_rdata     (stage_rdata),
      .o_commit_start    (commit_start),
      .o_commit_bank     (commit_bank),
      .o_commit_seg      (commit_seg),
      .o_commit_length   (commit_length),
      .o_commit_capture  (commit_capture),
      .i_commit_busy     (commit_busy),
      .i_commit_bank     (commit_active_bank),
      .i_commit_last_chunk(commit_last_chunk),
      .i_commit_done     (commit_done),
      .i_commit_abort    (commit_abort),
      .i_read_pending    (read_pending)
  );

  sbr_iae_resp #(
      .HUB_ID      (HUB_ID),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (NUM_SEGS),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_resp (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rsp_valid     (req_valid),
      .o_rsp_ready     (req_ready),
      .o_rsp_word_ready(req_word_ready),
      .i_rsp_code      (req_code),
      .i_rsp_length    (req_length),
      .i_rsp_seq       (req_seq),
      .i_rsp_detail    (req_detail),
      .i_rsp_word      (req_word),
      .o_local_flit    (rsp_flit),
      .o_local_valid   (rsp_valid),
      .i_local_ready   (rsp_ready),
      .i_rsp_bank      (rsp_bank),
      .i_rsp_chunk     (rsp_chunk),
      .o_read_pending  (read_pending),
      .o_stage_req     (resp_stage_req),
      .o_stage_bank    (resp_stage_bank),
      .o_stage_addr    (resp_stage_addr),
      .i_stage_grant   (resp_stage_grant),
      .i_stage_rdata   (stage_rdata)
  );

  sbr_stage u_stage (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cmd_req    (cmd_stage_req),
      .i_cmd_we     (cmd_stage_we),
      .i_cmd_bank   (cmd_stage_bank),
      .i_cmd_addr   (cmd_stage_addr),
      .i_cmd_wdata  (cmd_stage_wdata),
      .o_cmd_grant  (cmd_stage_grant),
      .i_shift_req  (shift_stage_req),
      .i_shift_we   (shift_stage_we),
      .i_shift_bank (commit_active_bank),
      .i_shift_addr (shift_stage_addr),
      .i_shift_wdata(shift_stage_wdata),
      .o_shift_grant(shift_stage_grant),
      .i_resp_req   (resp_stage_req),
      .i_resp_bank  (resp_stage_bank),
      .i_resp_addr  (resp_stage_addr),
      .o_resp_grant (resp_stage_grant),
      .o_rdata      (stage_rdata)
  );

  sbr_iae_shift #(
      .NUM_SEGS(NUM_SEGS)
  ) u_shift (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (commit_start),
      .i_start_bank   (commit_bank),
      .i_start_seg    (commit_seg),
      .i_start_length (commit_length),
      .i_start_capture(commit_capture),
      .i_stop         (stop),
      .o_busy         (commit_busy),
      .o_bank         (commit_active_bank),
      .o_last_chunk   (commit_last_chunk),
      .o_done         (commit_done),
      .o_abort        (commit_abort),
      .o_ram_req      (shift_stage_req),
      .o_ram_we       (shift_stage_we),
      .o_ram_addr     (shift_stage_addr),
      .o_ram_wdata    (shift_stage_wdata),
      .i_ram_rdata    (stage_rdata[commit_active_bank]),
      .o_seg_sel      (seg_sel),
      .o_seg_capture  (seg_capture),
      .o_seg_shift    (seg_shift),
      .o_seg_update   (seg_update),
      .o_seg_tdi      (seg_tdi),
      .i_seg_tdo      (seg_tdo)
  );

  sbr_regs #(
      .HUB_ID      (HUB_ID),
      .NUM_MEMS    (NUM_MEMS),
      .NUM_SEGS    (NUM_SEGS),
      .ADDR_W      (ADDR_W),
      .MEM_COL_BITS(MEM_COL_BITS)
  ) u_regs (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pkt_req         (pkt_req),
      .i_pkt_write       (pkt_write),
      .i_pkt_addr        (pkt_addr),
      .i_pkt_wdata       (pkt_wdata),
      .o_pkt_done        (pkt_done),
      .o_pkt_rdata       (pkt_rdata),
      .o_pkt_status      (pkt_status),
      .i_apb_req         (apb_req),
      .i_apb_write       (apb_write),
      .i_apb_addr        (apb_addr),
      .i_apb_wdata       (apb_wdata),
      .o_apb_done        (apb_done),
      .o_apb_rdata       (apb_rdata),
      .o_apb_error       (apb_error),
      .i_up_state        (up_state),
      .i_dn_state        (dn_state),
      .i_up_counters     (up_counters),
      .i_dn_counters     (dn_counters),
      .i_link_event      (link_event),
      .i_seq_expected    (seq_expected),
      .i_seq_replay_valid(seq_replay_valid),
      .i_irq_events      (irq_events),
      .i_seq_running     (seq_running),
      .i_seq_status      (seq_status),
      .i_live_state      (live_state),
      .i_live_timeout    (live_timeout),
      .i_live_row        (live_row),
      .o_up_stop_req     (up_stop_req),
      .o_dn_stop_req     (dn_stop_req),
      .o_counters_clear  (counters_clear),
      .o_boot_reload     (boot_reload),
      .o_start_run       (start_run),
      .o_bg_solid        (bg_solid),
      .o_bg_checker      (bg_checker),
      .o_wdog_exp        (wdog_exp),
      .o_march_len       (march_len),
      .o_march           (march),
      .o_record_state    (record_state),
      .o_record_row      (record_row),
      .i_record_load     (record_load),
      .i_record_state    (record_state_in),
      .i_record_row      (record_row_in),
      .o_irq             (irq)
  );

  sbr_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_req    (apb_req),
      .o_write  (apb_write),
      .o_addr   (apb_addr),
      .o_wdata  (apb_wdata),
      .i_done   (apb_done),
      .i_rdata  (apb_rdata),
      .i_error  (apb_error)
  );

  // error reporting; the first error ends the test
  bit reported = 0;
  bit trace = 0;

  function automatic void fail(string msg);
    $display("%0t: %s", $time, msg);
    if (!reported) $display("FAIL tb_engine: %s", msg);
    reported = 1;
    $fatal(1, "%s", msg);
  endfunction

  final begin
    if (!reported) $display("FAIL tb_engine: stopped at %0t by an assertion", $time);
  end

  function automatic void progress(string name);
    $display("%0t: %s", $time, name);
  endfunction

  // cycle watchdog
  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // register map model

  logic m_up_stop;
  logic m_dn_stop;
  logic m_clear;
  logic m_start;
  logic [IRQ_W-1:0] m_irq_status;
  logic [IRQ_W-1:0] m_irq_enable;
  logic m_boot_mode;
  logic m_bg_solid;
  logic m_bg_checker;
  logic [4:0] m_wdog;
  logic [3:0] m_march_len;
  logic [10:0] m_march[MARCH_MAX_ELEMS];
  logic [2:0] m_rec_state[NUM_MEMS];
  logic [ROW_W-1:0] m_rec_row[NUM_MEMS];

  typedef struct {
    bit write;
    reg_addr_t addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    int unsigned result;
  } access_t;

  access_t pkt_acc_q[$];
  access_t apb_pred_q[$];
  bit pkt_pending;
  bit apb_pending;
  access_t pkt_last;
  access_t apb_last;
  int unsigned collisions = 0;
  int unsigned apb_grants = 0;
  int unsigned w1c_event_hits = 0;

  function automatic logic [31:0] id_value();
    return {16'h5b15, 8'h01, 4'h0, HUB_ID};
  endfunction

  function automatic logic [31:0] param_value();
    logic [31:0] v = '0;
    v[4:0]   = 5'(NUM_MEMS);
    v[12:8]  = 5'(ADDR_W);
    v[18:16] = 3'(MEM_COL_BITS);
    v[30:24] = 7'(NUM_SEGS);
    return v;
  endfunction

  function automatic void model_reset();
    m_up_stop = 0;
    m_dn_stop = 0;
    m_clear = 0;
    m_start = 0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_boot_mode = 0;
    m_bg_solid = 1;
    m_bg_checker = 0;
    m_wdog = 5'd20;
    m_march_len = 4'd6;
    // march c-: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
    // element = {down, last_op[1:0], op3..op0}, op = {invert, write}
    m_march[0] = {1'b0, 2'd0, 2'b00, 2'b00, 2'b00, 2'b01};
    m_march[1] = {1'b0, 2'd1, 2'b00, 2'b00, 2'b11, 2'b00};
    m_march[2] = {1'b0, 2'd1, 2'b00, 2'b00, 2'b01, 2'b10};
    m_march[3] = {1'b1, 2'd1, 2'b00, 2'b00, 2'b11, 2'b00};
    m_march[4] = {1'b1, 2'd1, 2'b00, 2'b00, 2'b01, 2'b10};
    m_march[5] = {1'b0, 2'd0, 2'b00, 2'b00, 2'b00, 2'b00};
    m_march[6] = '0;
    m_march[7] = '0;
    for (int i = 0; i < NUM_MEMS; i++) begin
      m_rec_state[i] = '0;
      m_rec_row[i]   = '0;
    end
  endfunction

  // register map lookup from the interface description
  function automatic void model_lookup(input reg_addr_t addr, output bit mapped,
                                       output bit writable, output logic [31:0] value);
    int unsigned a = addr;
    mapped = 1;
    writable = 0;
    value = '0;
    if (a == 'h000) value = id_value();
    else if (a == 'h001) value = param_value();
    else if (a == 'h004) begin
      writable = 1;
      value[0] = m_up_stop;
      value[1] = m_dn_stop;
    end else if (a == 'h005) begin
      value[0] = up_state.rx_locked;
      value[1] = up_state.tx_up;
      value[4:2] = up_state.credits;
      value[8] = dn_state.rx_locked;
      value[9] = dn_state.tx_up;
      value[12:10] = dn_state.credits;
    end else if (a == 'h006) begin
      value[7:0]   = up_counters.crc_errors;
      value[15:8]  = up_counters.stomped;
      value[23:16] = up_counters.frame_errors;
    end else if (a == 'h007) begin
      value[7:0]   = dn_counters.crc_errors;
      value[15:8]  = dn_counters.stomped;
      value[23:16] = dn_counters.frame_errors;
    end else if (a == 'h008) begin
      value[7:0] = seq_expected;
      value[8]   = seq_replay_valid;
    end else if (a == 'h00c) begin
      writable   = 1;
      value[4:0] = m_irq_status;
    end else if (a == 'h00d) begin
      writable   = 1;
      value[4:0] = m_irq_enable;
    end else if (a == 'h010) begin
      writable = 1;
      value[0] = m_boot_mode;
      value[4] = m_bg_solid;
      value[5] = m_bg_checker;
      value[12:8] = m_wdog;
    end else if (a == 'h011) value[15:0] = seq_status;
    else if (a == 'h012) begin
      writable   = 1;
      value[3:0] = m_march_len;
    end else if (a >= 'h018 && a < 'h020) begin
      writable = 1;
      value[10:0] = m_march[a-'h018];
    end else if (a >= 'h020 && a < 'h020 + NUM_MEMS) begin
      value[2:0] = live_state[a-'h020];
      value[4] = live_timeout[a-'h020];
      value[31:16] = live_row[a-'h020];
    end else if (a >= 'h030 && a < 'h030 + NUM_MEMS) begin
      writable = 1;
      value[2:0] = m_rec_state[a-'h030];
      value[31:16] = 16'(m_rec_row[a-'h030]);
    end else mapped = 0;
  endfunction

  function automatic access_t model_access(bit write, reg_addr_t addr, logic [31:0] wdata);
    access_t acc;
    bit mapped;
    bit writable;
    logic [31:0] value;
    model_lookup(addr, mapped, writable, value);
    acc.write = write;
    acc.addr  = addr;
    acc.wdata = wdata;
    acc.rdata = '0;
    if (!write) begin
      acc.result = mapped ? RES_OK : RES_BAD_ADDR;
      acc.rdata  = mapped ? value : '0;
    end else if (!writable) acc.result = RES_BAD_ADDR;
    // boot control, march program and record are frozen while the sequencer runs, and
    // the record also in the cycle the sequencer writes it
    else if ((addr >= 'h030 || addr == 'h010 || addr == 'h012 || (addr >= 'h018 && addr <= 'h01f))
             && seq_running || (addr >= 'h030 && record_load))
      acc.result = RES_REFUSED;
    else acc.result = RES_OK;
    return acc;
  endfunction

  function automatic rsp_code_e result_code(int unsigned result);
    case (result)
      RES_OK: return RSP_OK;
      RES_BAD_ADDR: return RSP_BAD_ADDR;
      default: return RSP_REFUSED;
    endcase
  endfunction

  // cycle model of the register file, checked at every clock edge
  always @(posedge clk) begin
    access_t acc;
    bit access_apb;
    logic [IRQ_W-1:0] w1c;
    logic next_clear;
    logic next_start;
    if (!rst_n) begin
      model_reset();
      pkt_acc_q.delete();
      // a transfer granted before the reset edge completes at that edge
      if (!apb_pending) apb_pred_q.delete();
      pkt_pending = 0;
      apb_pending = 0;
    end else begin
      // results of the previous cycle
      if (pkt_done !== pkt_pending)
        fail($sformatf("pkt done %0b, expected %0b", pkt_done, pkt_pending));
      if (apb_done !== apb_pending)
        fail($sformatf("apb done %0b, expected %0b", apb_done, apb_pending));
      if (pkt_pending) begin
        if (pkt_rdata !== pkt_last.rdata || pkt_status !== result_code(pkt_last.result))
          fail($sformatf(
               "pkt access %03h: data %08h status %0d, expected %08h %0d",
               pkt_last.addr,
               pkt_rdata,
               pkt_status,
               pkt_last.rdata,
               result_code(
                   pkt_last.result
               )
               ));
      end
      if (apb_pending) begin
        if (apb_rdata !== apb_last.rdata || apb_error !== (apb_last.result != RES_OK))
          fail($sformatf(
               "apb access %03h: data %08h error %0b, expected %08h %0d",
               apb_last.addr,
               apb_rdata,
               apb_error,
               apb_last.rdata,
               apb_last.result
               ));
      end

      // outputs against the model state
      if (up_stop_req !== m_up_stop || dn_stop_req !== m_dn_stop) fail("stop request mismatch");
      if (counters_clear !== m_clear) fail("counter clear pulse mismatch");
      if (start_run !== m_start) fail("start run pulse mismatch");
      if (boot_reload !== m_boot_mode || bg_solid !== m_bg_solid || bg_checker !== m_bg_checker
          || wdog_exp !== m_wdog)
        fail("boot control outputs mismatch");
      if (march_len !== m_march_len) fail("march length mismatch");
      for (int e = 0; e < MARCH_MAX_ELEMS; e++)
      if (march[e] !== m_march[e])
        fail($sformatf("march element %0d is %03h, expected %03h", e, march[e], m_march[e]));
      for (int i = 0; i < NUM_MEMS; i++)
      if (record_state[i] !== m_rec_state[i] || record_row[i] !== 16'(m_rec_row[i]))
        fail($sformatf("record %0d mismatch", i));
      if (irq !== |(m_irq_status & m_irq_enable)) fail("irq mismatch");

      // this cycle's access, packet side first
      pkt_pending = 0;
      apb_pending = 0;
      access_apb  = apb_req && !pkt_req;
      if (apb_req && pkt_req) collisions++;
      w1c = '0;
      next_clear = 0;
      next_start = 0;
      if (pkt_req || apb_req) begin
        if (pkt_req) acc = model_access(pkt_write, pkt_addr, pkt_wdata);
        else acc = model_access(apb_write, apb_addr, apb_wdata);
        if (trace)
          $display("%0t: access pkt %0b write %0b addr %03h", $time, pkt_req, acc.write, acc.addr);
        if (pkt_req) begin
          pkt_pending = 1;
          pkt_last = acc;
          pkt_acc_q.push_back(acc);
        end else begin
          apb_pending = 1;
          apb_last = acc;
          apb_pred_q.push_back(acc);
          apb_grants++;
        end
        if (acc.write && acc.result == RES_OK) begin
          int unsigned a;
          a = acc.addr;
          if (a == 'h004) begin
            m_up_stop  = acc.wdata[0];
            m_dn_stop  = acc.wdata[1];
            next_clear = acc.wdata[8];
          end else if (a == 'h00c) w1c = acc.wdata[4:0];
          else if (a == 'h00d) m_irq_enable = acc.wdata[4:0];
          else if (a == 'h010) begin
            m_boot_mode = acc.wdata[0];
            next_start = acc.wdata[1];
            m_bg_solid = acc.wdata[4];
            m_bg_checker = acc.wdata[5];
            m_wdog = acc.wdata[12:8];
          end else if (a == 'h012) m_march_len = acc.wdata[3:0];
          else if (a >= 'h018 && a < 'h020) m_march[a-'h018] = acc.wdata[10:0];
          else if (a >= 'h030) begin
            m_rec_state[a-'h030] = acc.wdata[2:0];
            m_rec_row[a-'h030]   = acc.wdata[16+:ROW_W];
          end
        end
      end
      if ((w1c & (irq_events | (IRQ_W'(link_event) << IRQ_LINK))) != 0) w1c_event_hits++;
      m_irq_status = (m_irq_status & ~w1c) | irq_events | (IRQ_W'(link_event) << IRQ_LINK);
      if (record_load) begin
        for (int i = 0; i < NUM_MEMS; i++) begin
          m_rec_state[i] = record_state_in[i];
          m_rec_row[i]   = record_row_in[i][ROW_W-1:0];
        end
      end
      m_clear = next_clear;
      m_start = next_start;
    end
  end

  // engine model: sequence rule and responses in command order

  typedef struct {
    cmd_hdr_t hdr;
    logic [31:0] words[MAX_PAYLOAD];
    int unsigned body;
    bit end_bad;
    int cut;
    bit no_route;
    bit lone;
    bit head_busy;
    int unsigned end_cycle;
  } command_t;

  typedef struct {
    rsp_hdr_t hdr;
    logic [31:0] words[MAX_PAYLOAD];
    bit [MAX_PAYLOAD-1:0] unknown;
    int unsigned body;
  } response_t;

  command_t cmd_q[$];
  seq_t e_expected;
  seq_t e_last;
  bit e_replay_valid;
  rsp_code_e e_cached;
  int unsigned responses = 0;
  int unsigned dropped = 0;
  int unsigned code_count[16];
  response_t last_response;

  // staging and segment model

  typedef struct {
    int unsigned seg;
    logic bank;
    logic [SHIFT_LEN_W-1:0] length;
    logic capture;
    logic [SEG_LEN-1:0] prior;
    bit aborted;
  } start_t;

  typedef struct {
    int unsigned seg;
    logic [SEG_LEN-1:0] value;
  } update_t;

  typedef struct {
    bit busy_seen;
    bit idle_seen;
    bit [NUM_SEGS-1:0] segment_high_seen;
    bit [NUM_SEGS-1:0] segment_low_seen;
  } judge_t;

  // banks as the specification describes them; unknown words are not compared
  logic [31:0] m_data[NUM_BANKS][BANK_WORDS];
  bit m_known[NUM_BANKS][BANK_WORDS];
  bit [CHUNKS_PER_BANK-1:0] m_valid[NUM_BANKS];
  bit m_captured[NUM_BANKS];
  bit m_aborted[NUM_BANKS];

  // segments of the environment, each 4,096 bits long
  logic [SEG_LEN-1:0] seg_reg[NUM_SEGS];
  logic [SEG_LEN-1:0] seg_capture_value[NUM_SEGS];

  start_t start_q[$];
  update_t update_seen_q[$];
  update_t update_expected_q[$];
  judge_t judge_q[$];
  judge_t judge_now;
  bit judge_open = 0;
  bit head_busy_now = 0;
  rsp_code_e got_code;
  int unsigned starts = 0;
  int unsigned updates_checked = 0;
  int unsigned commits_ok = 0;
  int unsigned busy_answers = 0;
  int unsigned segment_busy_answers = 0;

  // aborts seen on the segment side, applied to the bank flags in command order
  typedef struct {
    int unsigned cycle;
    bit bank;
  } abort_t;

  abort_t abort_q[$];
  int unsigned aborts = 0;

  function automatic void shift_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      m_valid[b] = '0;
      m_captured[b] = 0;
      m_aborted[b] = 0;
      // the staging ram keeps its words, but a copy cut by the reset leaves a chunk half written
      for (int w = 0; w < BANK_WORDS; w++) m_known[b][w] = 0;
    end
    start_q.delete();
    update_seen_q.delete();
    update_expected_q.delete();
    judge_q.delete();
    judge_open = 0;
    abort_q.delete();
  endfunction

  // a commit stopped by the sequencer: no done, so the valid bits stay clear
  function automatic void shift_abort_flags(bit bank);
    m_valid[bank] = '0;
    m_captured[bank] = 0;
    m_aborted[bank] = 1;
    for (int w = 0; w < BANK_WORDS; w++) m_known[bank][w] = 0;
  endfunction

  function automatic void shift_abort(bit bank);
    shift_abort_flags(bank);
    update_expected_q.delete();
    update_seen_q.delete();
  endfunction

  function automatic void match_updates();
    update_t seen;
    update_t expected;
    while (update_seen_q.size() > 0 && update_expected_q.size() > 0) begin
      seen = update_seen_q.pop_front();
      expected = update_expected_q.pop_front();
      if (seen.seg != expected.seg) fail($sformatf("update of segment %0d, expected %0d", seen.seg,
                                                   expected.seg));
      else if (seen.value !== expected.value)
        fail($sformatf("segment %0d updated with wrong data", seen.seg));
      updates_checked++;
    end
  endfunction

  // the segments: capture, shift toward bit 0, update
  for (genvar s = 0; s < NUM_SEGS; s++) begin : g_seg_tdo
    assign seg_tdo[s] = seg_reg[s][0];
  end

  always @(posedge clk) begin
    if ((seg_sel & (seg_sel - 1'b1)) != '0) fail("segment select not one-hot");
    if ((seg_capture || seg_shift || seg_update) && seg_sel == '0)
      fail("segment step without a select");
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (seg_sel[s]) begin
        if (seg_capture) seg_reg[s] <= seg_capture_value[s];
        else if (seg_shift) seg_reg[s] <= {seg_tdi, seg_reg[s][SEG_LEN-1:1]};
        else if (seg_update) begin
          update_seen_q.push_back('{seg: s, value: seg_reg[s]});
          match_updates();
        end
      end
    end
  end

  // A stand-in for a segment controller on COMPANION_SEG. Its busy bit rises in
  // the cycle after the segment's update pulse and holds for companion_hold
  // cycles, and a capture or shift of the segment in that time is an error.
  localparam int unsigned COMPANION_SEG = 2;

  int unsigned companion_hold = 0;
  int unsigned companion_left = 0;
  logic [NUM_SEGS-1:0] seg_busy_set;
  logic [NUM_SEGS-1:0] seg_busy_companion;

  always @(posedge clk) begin
    if (rst_n && companion_left != 0 && seg_sel[COMPANION_SEG] && (seg_capture || seg_shift))
      fail("segment shifted while its controller was busy");
    if (!rst_n) companion_left <= 0;
    else if (companion_hold != 0 && seg_sel[COMPANION_SEG] && seg_update)
      companion_left <= companion_hold;
    else if (companion_left != 0) companion_left <= companion_left - 1;
  end

  assign seg_busy_companion = NUM_SEGS'(companion_left != 0) << COMPANION_SEG;
  assign seg_busy = seg_busy_set | seg_busy_companion;

  // segment state when a commit starts, before the engine touches it
  always @(posedge clk) begin
    start_t st;
    if (rst_n && commit_start) begin
      st.seg = commit_seg;
      st.bank = commit_bank;
      st.length = commit_length;
      st.capture = commit_capture;
      st.aborted = 0;
      if (commit_seg >= NUM_SEGS) fail("commit started on a segment out of range");
      else st.prior = commit_capture ? seg_capture_value[commit_seg] : seg_reg[commit_seg];
      start_q.push_back(st);
      starts++;
    end
  end

  // an abort takes back the update of its commit, whether or not its response was checked
  always @(posedge clk) begin
    if (rst_n && commit_abort) begin
      aborts++;
      abort_q.push_back('{cycle: cycle, bank: commit_active_bank});
      if (start_q.size() > 0) start_q[start_q.size()-1].aborted = 1;
      else if (update_expected_q.size() > 0) void'(update_expected_q.pop_back());
    end
  end

  // commit engine activity from the end of each good packet to its response
  always @(posedge clk) begin
    if (!rst_n) begin
      judge_q.delete();
      judge_open = 0;
    end else begin
      if (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD) begin
        judge_open = 1;
        judge_now = '{busy_seen: 0, idle_seen: 0, segment_high_seen: '0, segment_low_seen: '0};
      end
      if (judge_open) begin
        if (commit_busy) judge_now.busy_seen = 1;
        else judge_now.idle_seen = 1;
        judge_now.segment_high_seen |= seg_busy;
        judge_now.segment_low_seen |= ~seg_busy;
      end
      if (req_valid && req_ready) begin
        judge_q.push_back(judge_now);
        judge_open = 0;
      end
    end
  end

  function automatic rsp_code_e commit_check(command_t c);
    bit bank = c.hdr.arg[ARG_COMMIT_BANK_BIT];
    int unsigned seg = c.hdr.arg[ARG_SEG_W-1:0];
    int unsigned length = c.words[0][SHIFT_LEN_W-1:0];
    int unsigned last;
    if (seg >= NUM_SEGS) return RSP_BAD_ADDR;
    if (length == 0 || length > MAX_SHIFT_BITS) return RSP_BAD_LEN;
    if (!pwr_good) return RSP_NO_POWER;
    if (m_captured[bank]) return RSP_NOT_READY;
    last = (length - 1) / (WORDS_PER_CHUNK * 32);
    for (int chunk = 0; chunk <= last; chunk++) if (!m_valid[bank][chunk]) return RSP_NOT_READY;
    return RSP_OK;
  endfunction

  // an accepted commit: the bank takes the segment's bits, the segment the bank's
  function automatic void commit_apply(command_t c);
    bit bank = c.hdr.arg[ARG_COMMIT_BANK_BIT];
    int unsigned seg = c.hdr.arg[ARG_SEG_W-1:0];
    int unsigned length = c.words[0][SHIFT_LEN_W-1:0];
    bit capture = c.hdr.arg[ARG_CAPTURE_BIT];
    int unsigned last = (length - 1) / (WORDS_PER_CHUNK * 32);
    start_t st;
    logic [SEG_LEN-1:0] after;
    bit known = 1;
    commits_ok++;
    if (start_q.size() == 0) begin
      fail("accepted commit without a start of the commit engine");
      return;
    end
    st = start_q.pop_front();
    if (st.seg != seg || st.bank !== bank || st.length !== 13'(length) || st.capture !== capture)
      fail($sformatf("commit started with seg %0d bank %0b length %0d capture %0b", st.seg, st.bank,
                     st.length, st.capture));
    after = st.prior >> length;
    for (int k = 0; k < length; k++) begin
      if (!m_known[bank][k/32]) known = 0;
      after[SEG_LEN-length+k] = m_data[bank][k/32][k%32];
    end
    for (int k = 0; k < length; k++) m_data[bank][k/32][k%32] = st.prior[k];
    if (known && !st.aborted) begin
      update_expected_q.push_back('{seg: seg, value: after});
      match_updates();
    end else if (!st.aborted) begin
      update_seen_q.delete();
    end
    m_valid[bank] = '0;
    for (int chunk = 0; chunk <= last; chunk++) m_valid[bank][chunk] = 1;
    m_captured[bank] = 1;
  endfunction

  // a segment out of range gets BAD_ADDR whatever the busy bits, and a bit that
  // changed inside the window may have been read either way
  function automatic bit segment_refused(judge_t judge, int unsigned seg);
    if (seg >= NUM_SEGS || !judge.segment_high_seen[seg]) return 0;
    return !judge.segment_low_seen[seg] || got_code == RSP_BUSY;
  endfunction

  function automatic void predict_shift(command_t c, ref response_t r);
    bit bank = c.hdr.arg[ARG_BANK_BIT];
    int unsigned chunk = c.hdr.arg[ARG_CHUNK_W-1:0];
    judge_t judge;
    rsp_code_e code;
    case (c.hdr.opcode)
      OP_SHIFT_LOAD: begin
        if (c.hdr.length != 8) r.hdr.code = RSP_BAD_LEN;
        else if (c.head_busy) r.hdr.code = RSP_BUSY;
        else begin
          if (m_captured[bank]) m_valid[bank] = '0;
          m_captured[bank] = 0;
          m_aborted[bank] = 0;
          m_valid[bank][chunk] = 1;
          for (int w = 0; w < WORDS_PER_CHUNK; w++) begin
            m_data[bank][chunk*WORDS_PER_CHUNK+w] = c.words[w];
            m_known[bank][chunk*WORDS_PER_CHUNK+w] = 1;
          end
        end
      end
      OP_SHIFT_READ: begin
        if (c.hdr.length != 0) r.hdr.code = RSP_BAD_LEN;
        else if (c.head_busy) r.hdr.code = RSP_BUSY;
        else if (m_aborted[bank]) r.hdr.code = RSP_ABORTED;
        else if (!m_captured[bank] || !m_valid[bank][chunk]) r.hdr.code = RSP_NOT_READY;
        else begin
          r.hdr.length = 8;
          r.body = 8;
          for (int w = 0; w < WORDS_PER_CHUNK; w++) begin
            r.words[w] = m_data[bank][chunk*WORDS_PER_CHUNK+w];
            r.unknown[w] = !m_known[bank][chunk*WORDS_PER_CHUNK+w];
          end
        end
      end
      default: begin
        if (judge_q.size() == 0) begin
          fail("commit response without a judgement window");
          return;
        end
        judge = judge_q.pop_front();
        if (c.hdr.length != 1) r.hdr.code = RSP_BAD_LEN;
        else if (c.hdr.seq == e_expected) begin
          // the engine may end in the cycles between the packet end and the judgement
          if (judge.busy_seen && (!judge.idle_seen || got_code == RSP_BUSY)) begin
            r.hdr.code = RSP_BUSY;
          end else if (segment_refused(judge, c.hdr.arg[ARG_SEG_W-1:0])) begin
            r.hdr.code = RSP_BUSY;
            segment_busy_answers++;
          end else begin
            code = commit_check(c);
            r.hdr.code = code;
            e_last = e_expected;
            e_expected = (e_expected == 8'd255) ? 8'd1 : e_expected + 8'd1;
            e_replay_valid = 1;
            e_cached = code;
            if (code == RSP_OK) commit_apply(c);
          end
        end else if (e_replay_valid && c.hdr.seq == e_last) begin
          r.hdr.code = e_cached;
        end else begin
          r.hdr.code   = RSP_SEQ_ERR;
          r.hdr.detail = ARG_W'(e_expected);
        end
        return;
      end
    endcase
    if (judge_q.size() == 0) fail("response without a judgement window");
    else void'(judge_q.pop_front());
  endfunction


  function automatic void engine_reset();
    e_expected = '0;
    e_last = '0;
    e_replay_valid = 0;
    e_cached = RSP_OK;
    cmd_q.delete();
    shift_reset();
  endfunction

  function automatic bit pop_access(output access_t acc, input bit write, input reg_addr_t addr,
                                    input string what);
    if (pkt_acc_q.size() == 0) begin
      fail($sformatf("%s: no register access seen", what));
      return 0;
    end
    acc = pkt_acc_q.pop_front();
    if (acc.write !== write || acc.addr !== addr) begin
      fail($sformatf(
           "%s: access %0b %03h, expected %0b %03h", what, acc.write, acc.addr, write, addr));
      return 0;
    end
    return 1;
  endfunction

  function automatic response_t predict(command_t c);
    response_t r;
    access_t   acc;
    r.hdr  = '{hub_id: HUB_ID, code: RSP_OK, length: 0, seq: c.hdr.seq, detail: 0};
    r.body = 0;
    r.unknown = '0;
    if (!c.no_route && c.hdr.opcode inside {OP_SHIFT_LOAD, OP_SHIFT_COMMIT, OP_SHIFT_READ}) begin
      predict_shift(c, r);
      return r;
    end
    if (judge_q.size() == 0) fail("response without a judgement window");
    else void'(judge_q.pop_front());
    if (c.no_route) begin
      r.hdr.code   = RSP_NO_ROUTE;
      r.hdr.detail = ARG_W'(c.hdr.hop);
      return r;
    end
    case (c.hdr.opcode)
      4'd0: begin
        if (c.hdr.length != 0) r.hdr.code = RSP_BAD_LEN;
        else begin
          r.hdr.length = 2;
          r.body = 2;
          r.words[0] = id_value();
          r.words[1] = param_value();
        end
      end
      4'd1: begin
        if (c.hdr.length != 0) r.hdr.code = RSP_BAD_LEN;
        else if (c.hdr.arg[11:10] != 0) r.hdr.code = RSP_BAD_ADDR;
        else if (pop_access(acc, 0, c.hdr.arg[9:0], "reg read")) begin
          r.hdr.code = result_code(acc.result);
          if (acc.result == RES_OK) begin
            r.hdr.length = 1;
            r.body = 1;
            r.words[0] = acc.rdata;
            if (c.hdr.arg[9:0] == 'h008) r.words[0] = {23'd0, e_replay_valid, e_expected};
          end
        end
      end
      4'd2: begin
        if (c.hdr.length != 1) r.hdr.code = RSP_BAD_LEN;
        else if (c.hdr.seq == e_expected) begin
          if (c.hdr.arg[11:10] != 0) r.hdr.code = RSP_BAD_ADDR;
          else if (pop_access(acc, 1, c.hdr.arg[9:0], "reg write")) begin
            if (acc.wdata !== c.words[0]) fail("reg write data differs from the payload");
            r.hdr.code = result_code(acc.result);
          end
          // 0 is expected only after a reset: 255 is followed by 1
          e_last = e_expected;
          e_expected = (e_expected == 8'd255) ? 8'd1 : e_expected + 8'd1;
          e_replay_valid = 1;
          e_cached = rsp_code_e'(r.hdr.code);
        end else if (e_replay_valid && c.hdr.seq == e_last) begin
          r.hdr.code = e_cached;
        end else begin
          r.hdr.code   = RSP_SEQ_ERR;
          r.hdr.detail = ARG_W'(e_expected);
        end
      end
      default: r.hdr.code = RSP_BAD_OPCODE;
    endcase
    return r;
  endfunction

  // cycle of the last command end taken by the engine
  int unsigned cmd_end_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD) cmd_end_cycle = cycle;
  end

  // response monitor
  response_t got;
  bit in_response = 0;

  function automatic void check_response(response_t g);
    command_t  c;
    response_t r;
    while (cmd_q.size() > 0 && (cmd_q[0].end_bad || cmd_q[0].lone)) begin
      void'(cmd_q.pop_front());
      dropped++;
    end
    if (cmd_q.size() == 0) begin
      fail($sformatf("response %08h without a command", g.hdr));
      return;
    end
    c = cmd_q.pop_front();
    if (trace)
      $display(
          "%0t: predict %08h nr %0b body %0d got %08h", $time, c.hdr, c.no_route, c.body, g.hdr
      );
    got_code = rsp_code_e'(g.hdr.code);
    while (abort_q.size() > 0 && abort_q[0].cycle < c.end_cycle)
      shift_abort_flags(abort_q.pop_front().bank);
    r = predict(c);
    if (r.hdr.code == RSP_BUSY) busy_answers++;
    if (trace)
      $display(
          "%0t: cmd %08h nr %0b -> %08h, expected %08h", $time, c.hdr, c.no_route, g.hdr, r.hdr
      );
    responses++;
    code_count[r.hdr.code]++;
    last_response = g;
    if (g.hdr !== r.hdr || g.body != r.body) begin
      fail($sformatf(
           "command %08h: response %08h body %0d, expected %08h body %0d",
           c.hdr,
           g.hdr,
           g.body,
           r.hdr,
           r.body
           ));
      return;
    end
    for (int i = 0; i < r.body; i++)
    if (!r.unknown[i] && g.words[i] !== r.words[i])
      fail($sformatf(
           "command %08h: word %0d is %08h, expected %08h", c.hdr, i, g.words[i], r.words[i]));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_response = 0;
    end else if (rsp_valid && rsp_ready) begin
      case (rsp_flit.kind)
        KIND_HEAD: begin
          if (in_response) fail("response header inside a response");
          in_response = 1;
          got.hdr = rsp_flit.data;
          got.body = 0;
        end
        KIND_BODY: begin
          if (!in_response) fail("response body outside a response");
          else if (got.body >= MAX_PAYLOAD) fail("response too long");
          else begin
            got.words[got.body] = rsp_flit.data;
            got.body++;
          end
        end
        KIND_END_GOOD: begin
          if (!in_response) fail("response end outside a response");
          else begin
            if (got.hdr.length != got.body) fail("response length field differs from its body");
            check_response(got);
          end
          in_response = 0;
        end
        default: fail("response ends bad");
      endcase
    end
  end

  // stimulus

  int unsigned cmd_gap_max = 0;
  int unsigned rsp_ready_pct = 100;
  bit hw_noise = 0;
  bit stop_noise = 0;
  bit stop_traffic = 0;

  always @(posedge clk) begin
    if (!rst_n) rsp_ready <= 1'b1;
    else rsp_ready <= ($urandom_range(99) < rsp_ready_pct);
  end

  // sequencer stops in random cycles, consecutive ones included
  always @(negedge clk) begin
    if (stop_noise) stop = rst_n && $urandom_range(999) < 3;
  end

  // segment busy bits, a new quarter of the segments every few hundred cycles,
  // and one segment whose bit is drawn again in every cycle
  localparam int unsigned FLICKER_SEG = 4;

  bit segment_noise = 0;
  bit segment_flicker = 0;

  always @(negedge clk) begin
    if (segment_noise && $urandom_range(255) == 0) begin
      for (int seg = 0; seg < NUM_SEGS; seg++) seg_busy_set[seg] = $urandom_range(3) == 0;
    end
    if (segment_flicker) seg_busy_set[FLICKER_SEG] = 1'($urandom);
  end

  // hardware inputs
  task automatic hw_idle();
    link_event  <= 0;
    irq_events  <= '0;
    record_load <= 0;
  endtask

  always @(posedge clk) begin
    if (hw_noise) begin
      link_event  <= ($urandom_range(99) < 2);
      irq_events  <= ($urandom_range(99) < 3) ? IRQ_W'($urandom) : '0;
      record_load <= ($urandom_range(199) == 0);
      if ($urandom_range(99) == 0) seq_running <= !seq_running;
      if ($urandom_range(49) == 0) begin
        up_state <= link_state_t'($urandom);
        dn_state <= link_state_t'($urandom);
        up_counters <= link_counters_t'($urandom);
        dn_counters <= link_counters_t'($urandom);
        seq_status <= 16'($urandom);
      end
      if ($urandom_range(49) == 0) begin
        for (int i = 0; i < NUM_MEMS; i++) begin
          live_state[i] <= 3'($urandom);
          live_timeout[i] <= 1'($urandom);
          live_row[i] <= 16'($urandom);
          record_state_in[i] <= 3'($urandom);
          record_row_in[i] <= 16'($urandom);
        end
      end
    end
  end

  // command driver: one process owns the stream, fed by a flit queue. A
  // reset empties the queue, so the packet in progress is abandoned.
  typedef struct {
    flit_t flit;
    logic no_route;
    bit last;
    command_t command;
  } tx_t;

  tx_t tx_q[$];
  int unsigned gap_left = 0;

  always @(posedge clk) begin
    tx_t done;
    if (!rst_n) begin
      cmd_valid <= tx_q.size() > 0;
      if (tx_q.size() > 0) begin
        cmd_flit <= tx_q[0].flit;
        cmd_no_route <= tx_q[0].no_route;
      end
    end else if (!cmd_valid || cmd_ready) begin
      if (cmd_valid) begin
        done = tx_q.pop_front();
        if (trace) $display("%0t: flit %09h accepted", $time, done.flit);
        if (done.flit.kind == KIND_HEAD)
          head_busy_now = commit_busy && commit_active_bank == done.flit.data[ARG_BANK_BIT];
        done.command.head_busy = head_busy_now;
        if (done.last) begin
          done.command.end_cycle = cycle;
          cmd_q.push_back(done.command);
        end
      end
      if (tx_q.size() > 0 && gap_left == 0) begin
        cmd_flit <= tx_q[0].flit;
        cmd_no_route <= tx_q[0].no_route;
        cmd_valid <= 1'b1;
        gap_left = $urandom_range(cmd_gap_max);
      end else begin
        cmd_valid <= 1'b0;
        if (gap_left > 0) gap_left--;
      end
    end
  end

  task automatic queue_packet(command_t c);
    tx_t t;
    t.no_route = c.no_route;
    t.command = c;
    t.last = 0;
    if (!c.lone) begin
      t.flit = '{data: c.hdr, kind: KIND_HEAD};
      tx_q.push_back(t);
      for (int i = 0; i < c.body && (!c.end_bad || c.cut < 0 || i < c.cut); i++) begin
        t.flit = '{data: c.words[i], kind: KIND_BODY};
        tx_q.push_back(t);
      end
    end
    // a bad end carries the trailer-seen bit unless the packet was cut short
    t.flit.kind = c.end_bad ? KIND_END_BAD : KIND_END_GOOD;
    t.flit.data = FLIT_W'(c.end_bad && !c.lone && c.cut < 0) << END_TRAILER_SEEN_BIT;
    t.last = 1;
    tx_q.push_back(t);
  endtask

  task automatic send(command_t c);
    while (tx_q.size() > 2 * MAX_PACKET_FLITS) @(posedge clk);
    queue_packet(c);
  endtask

  function automatic command_t make_cmd(logic [3:0] opcode, logic [3:0] length, seq_t seq,
                                        logic [11:0] arg, logic [31:0] word0 = 32'h0);
    command_t c;
    c.hdr  = '{hop: 4'd0, opcode: opcode, length: length, seq: seq, arg: arg};
    c.body = length;
    for (int i = 0; i < MAX_PAYLOAD; i++) c.words[i] = 32'($urandom);
    c.words[0] = word0;
    c.end_bad = 0;
    c.cut = -1;
    c.no_route = 0;
    c.lone = 0;
    c.head_busy = 0;
    return c;
  endfunction

  task automatic cmd(logic [3:0] opcode, logic [3:0] length, seq_t seq, logic [11:0] arg,
                     logic [31:0] word0 = 32'h0);
    send(make_cmd(opcode, length, seq, arg, word0));
  endtask

  task automatic reg_write(reg_addr_t addr, logic [31:0] data);
    cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, addr}, data);
  endtask

  // waits until every command sent has its response
  task automatic drain();
    int unsigned n = 0;
    while (n < 5000 && (tx_q.size() > 0 || cmd_q.size() > 0 || in_response || !cmd_ready || rsp_valid)) begin
      @(posedge clk);
      if (cmd_q.size() > 0 && (cmd_q[0].end_bad || cmd_q[0].lone) && !rsp_valid && cmd_ready
          && !req_valid)
        begin
        void'(cmd_q.pop_front());
        dropped++;
      end
      n++;
    end
    if (n >= 5000) fail("responses did not drain");
    repeat (2) @(posedge clk);
  endtask

  function automatic void expect_last(rsp_code_e code, logic [11:0] detail = 0);
    if (last_response.hdr.code != code || last_response.hdr.detail != detail)
      fail($sformatf(
           "directed: last response %08h, expected code %0d detail %03h",
           last_response.hdr,
           code,
           detail
           ));
  endfunction

  // apb master
  int unsigned resets = 0;
  int unsigned apb_setup_cycle = 0;
  int unsigned apb_setup_resets = 0;
  int unsigned apb_waits = 0;

  task automatic apb_setup(bit write, reg_addr_t addr, logic [31:0] data);
    apb_setup_cycle  = cycle;
    apb_setup_resets = resets;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= {addr, 2'($urandom)};
    pwdata <= data;
  endtask

  // one wait state, or two after a collision with a packet access
  task automatic apb_finish(output logic [31:0] rdata, output bit err);
    access_t pred;
    bit reset_seen = !rst_n;
    penable <= 1'b1;
    apb_waits = 0;
    @(posedge clk);
    while (!pready) begin
      if (!rst_n) reset_seen = 1;
      apb_waits++;
      @(posedge clk);
    end
    if (!rst_n) reset_seen = 1;
    if (resets == apb_setup_resets && !reset_seen && (apb_waits < 1 || apb_waits > 2))
      fail($sformatf("apb transfer to %03h took %0d wait states", paddr >> 2, apb_waits));
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    if (apb_pred_q.size() == 0) fail("apb transfer ended without a grant");
    else begin
      pred = apb_pred_q.pop_front();
      if (rdata !== pred.rdata || err !== (pred.result != RES_OK))
        fail($sformatf(
             "apb %0b %03h: prdata %08h pslverr %0b, expected %08h %0b",
             pred.write,
             pred.addr,
             rdata,
             err,
             pred.rdata,
             pred.result != RES_OK
             ));
    end
  endtask

  task automatic apb(bit write, reg_addr_t addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err);
    @(posedge clk);
    apb_setup(write, addr, data);
    @(posedge clk);
    apb_finish(rdata, err);
  endtask

  task automatic apb_read_reg(reg_addr_t addr, output logic [31:0] rdata);
    bit err;
    apb(0, addr, 0, rdata, err);
  endtask

  task automatic apb_write_reg(reg_addr_t addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, rdata, err);
  endtask

  function automatic reg_addr_t random_addr();
    int unsigned pick = $urandom_range(99);
    if (pick < 10) return reg_addr_t'($urandom_range(63));
    if (pick < 12) return reg_addr_t'($urandom);
    if (pick < 30) return reg_addr_t'('h018 + $urandom_range(7));
    if (pick < 45) return reg_addr_t'('h030 + $urandom_range(NUM_MEMS - 1));
    if (pick < 55) return reg_addr_t'('h020 + $urandom_range(NUM_MEMS));
    if (pick < 65) return 'h00c;
    if (pick < 72) return 'h00d;
    if (pick < 78) return 'h004;
    if (pick < 84) return 'h010;
    if (pick < 88) return 'h012;
    case ($urandom_range(
        5
    ))
      0: return 'h000;
      1: return 'h001;
      2: return 'h005;
      3: return 'h006;
      4: return 'h008;
      default: return 'h011;
    endcase
  endfunction

  task automatic apb_background();
    logic [31:0] rdata;
    bit err;
    while (!stop_traffic) begin
      repeat ($urandom_range(6)) @(posedge clk);
      apb($urandom_range(1), random_addr(), $urandom, rdata, err);
    end
  endtask

  // shift arguments, mostly the first chunks so that commits find their data
  function automatic logic [11:0] random_shift_arg();
    logic [11:0] arg = '0;
    arg[ARG_BANK_BIT] = 1'($urandom);
    arg[ARG_CHUNK_W-1:0] = ($urandom_range(3) == 0) ? 4'($urandom) : 4'($urandom_range(2));
    if ($urandom_range(9) == 0) arg[11:5] = 7'($urandom);
    return arg;
  endfunction

  function automatic logic [11:0] random_commit_arg();
    logic [11:0] arg = '0;
    arg[ARG_SEG_W-1:0] = ($urandom_range(9) == 0) ? 6'($urandom) : 6'($urandom_range(NUM_SEGS - 1));
    arg[ARG_COMMIT_BANK_BIT] = 1'($urandom);
    arg[ARG_CAPTURE_BIT] = 1'($urandom);
    return arg;
  endfunction

  function automatic logic [31:0] random_shift_length();
    logic [31:0] word = $urandom;
    int unsigned pick = $urandom_range(19);
    if (pick == 0) word[12:0] = 13'($urandom_range(1) ? 0 : $urandom_range(MAX_SHIFT_BITS + 1, 8191));
    else if (pick < 3) word[12:0] = 13'($urandom_range(1, MAX_SHIFT_BITS));
    else word[12:0] = 13'($urandom_range(1, 768));
    return word;
  endfunction

  function automatic command_t random_cmd();
    command_t c;
    int unsigned pick = $urandom_range(99);
    logic [3:0] opcode;
    logic [3:0] length;
    seq_t seq;
    logic [11:0] arg;
    if (pick < 15) opcode = OP_PING;
    else if (pick < 35) opcode = OP_REG_READ;
    else if (pick < 60) opcode = OP_REG_WRITE;
    else if (pick < 74) opcode = OP_SHIFT_LOAD;
    else if (pick < 82) opcode = OP_SHIFT_COMMIT;
    else if (pick < 94) opcode = OP_SHIFT_READ;
    else opcode = 4'($urandom_range(6, 15));
    case (opcode)
      OP_PING, OP_REG_READ, OP_SHIFT_READ: length = 0;
      OP_SHIFT_LOAD: length = 8;
      default: length = 1;
    endcase
    if ($urandom_range(19) == 0) length = 4'($urandom_range(8));
    pick = $urandom_range(99);
    if (pick < 70) seq = seq_expected;
    else if (pick < 85) seq = seq_expected - 1;
    else seq = seq_t'($urandom);
    arg = {2'b00, random_addr()};
    if ($urandom_range(29) == 0) arg[11:10] = 2'($urandom_range(1, 3));
    if (opcode inside {OP_SHIFT_LOAD, OP_SHIFT_READ}) begin
      arg = random_shift_arg();
    end else if (opcode == OP_SHIFT_COMMIT) begin
      arg = random_commit_arg();
    end
    c = make_cmd(opcode, length, seq, arg, $urandom);
    if (opcode == OP_SHIFT_COMMIT) c.words[0] = random_shift_length();
    if ($urandom_range(19) == 0) begin
      c.no_route = 1;
      c.hdr.hop  = 4'($urandom_range(1, 15));
    end
    if ($urandom_range(14) == 0) begin
      c.end_bad = 1;
      if ($urandom_range(1)) c.cut = $urandom_range(c.body);
    end
    if ($urandom_range(49) == 0) c.lone = 1;
    return c;
  endfunction

  // rst_n changes at the next falling edge, away from the driver and the
  // models, or with reset_at_edge by a nonblocking assignment at the rising
  // edge before it, as from a reset synchronizer. The units sample the same
  // values either way, and the task returns at the falling edge.
  task automatic reset_change(logic value);
    if (reset_at_edge) begin
      if (!clk) @(posedge clk);
      else if ($time % (2 * HALF_PERIOD) != HALF_PERIOD)
        fail("reset change asked for after a rising edge");
      rst_n <= value;
      @(negedge clk);
    end else begin
      @(negedge clk);
      rst_n = value;
    end
  endtask

  task automatic reset_begin();
    reset_change(1'b0);
    resets++;
    tx_q.delete();
    engine_reset();
  endtask

  task automatic reset_hub(int unsigned cycles = 3);
    reset_begin();
    repeat (cycles) @(posedge clk);
    reset_change(1'b1);
  endtask

  // directed cases

  // a packet and an apb transfer both start in the first cycle after a reset of
  // the given length
  task automatic test_first_cycle(int unsigned cycles = 3);
    logic [31:0] rdata;
    bit err;
    reset_begin();
    repeat (cycles - 1) @(posedge clk);
    queue_packet(make_cmd(OP_REG_READ, 0, 0, {2'b00, REG_ID}));
    @(posedge clk);
    reset_change(1'b1);
    if (!cmd_valid) fail("first-cycle packet is not presented");
    if (seq_expected !== '0 || seq_replay_valid !== 1'b0)
      fail($sformatf("sequence %0d replay %0b after reset", seq_expected, seq_replay_valid));
    apb_setup(0, REG_PARAM, 0);
    @(posedge clk);
    apb_finish(rdata, err);
    if (rdata !== param_value() || err) fail("first-cycle apb read of PARAM");
    drain();
    expect_last(RSP_OK);
    if (last_response.words[0] !== id_value()) fail("first-cycle packet read of ID");
  endtask

  task automatic test_collisions();
    logic [31:0] rdata;
    bit err;
    int unsigned seen = collisions;
    for (int offset = 0; offset < 8; offset++) begin
      fork
        cmd(OP_REG_READ, 0, 0, {2'b00, REG_IRQ_ENABLE});
        begin
          repeat (offset) @(posedge clk);
          apb(offset[0], REG_IRQ_ENABLE, 32'h15 + offset, rdata, err);
        end
      join
      drain();
    end
    if (collisions == seen) fail("no packet and apb collision was produced");
  endtask

  // an apb read set up around the cycle a ping is decoded; the ping reads no register,
  // so the read keeps to the wait states of a plain transfer or one collision
  task automatic test_ping_apb();
    logic [31:0] rdata;
    int delta;
    bit [3:0] aligned = '0;
    for (int offset = 0; offset < 10; offset++) begin
      fork
        begin
          repeat (4) @(posedge clk);
          cmd(OP_PING, 0, 8'(offset), 0);
        end
        begin
          repeat (offset) @(posedge clk);
          apb_read_reg(REG_ID, rdata);
        end
      join
      drain();
      expect_last(RSP_OK);
      if (rdata !== id_value()) fail("apb read of ID beside a ping");
      delta = int'(apb_setup_cycle) - int'(cmd_end_cycle);
      if (apb_waits > 2)
        fail($sformatf("apb read %0d cycles from a ping end took %0d wait states", delta, apb_waits
             ));
      if (delta >= -2 && delta <= 1) aligned[delta+2] = 1'b1;
    end
    if (aligned != '1)
      fail($sformatf("apb reads did not meet the ping end, offsets %04b", aligned));
  endtask

  task automatic test_retry();
    logic [31:0] rdata;
    seq_t s;
    // executed write, then its retry with other data
    s = seq_expected;
    cmd(OP_REG_WRITE, 1, s, {2'b00, REG_IRQ_ENABLE}, 32'h0000_000a);
    drain();
    expect_last(RSP_OK);
    cmd(OP_REG_WRITE, 1, s, {2'b00, REG_IRQ_ENABLE}, 32'h0000_0015);
    drain();
    expect_last(RSP_OK);
    apb_read_reg(REG_IRQ_ENABLE, rdata);
    if (rdata !== 32'h0000_000a) fail("a retried write was executed again");

    // the cache holds BAD_ADDR and REFUSED too
    cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_ID}, 32'h1);
    drain();
    expect_last(RSP_BAD_ADDR);
    cmd(OP_REG_WRITE, 1, seq_expected - 1, {2'b00, REG_ID}, 32'h1);
    drain();
    expect_last(RSP_BAD_ADDR);
    seq_running <= 1'b1;
    cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_RECORD0 + 10'(NUM_MEMS - 1)}, 32'h0123_0003);
    drain();
    expect_last(RSP_REFUSED);
    seq_running <= 1'b0;
    cmd(OP_REG_WRITE, 1, seq_expected - 1, {2'b00, REG_RECORD0 + 10'(NUM_MEMS - 1)}, 32'h0123_0003);
    drain();
    expect_last(RSP_REFUSED);
    apb_read_reg(REG_RECORD0 + 10'(NUM_MEMS - 1), rdata);
    if (rdata !== 32'h0) fail("a refused record write took effect");

    // two behind is a sequence error
    cmd(OP_REG_WRITE, 1, seq_expected - 2, {2'b00, REG_IRQ_ENABLE}, 32'h1f);
    drain();
    expect_last(RSP_SEQ_ERR, {4'h0, seq_expected});
  endtask

  task automatic test_wrap_and_reset();
    logic [31:0] rdata;
    while (seq_expected != 8'd255) begin
      reg_write(REG_MARCH_ELEM0 + 10'(seq_expected % 8), 32'($urandom));
      drain();
    end
    cmd(OP_REG_WRITE, 1, 8'd255, {2'b00, REG_IRQ_ENABLE}, 32'h3);
    drain();
    expect_last(RSP_OK);
    if (seq_expected !== 8'd1 || !seq_replay_valid) fail("sequence did not wrap to 1");
    cmd(OP_REG_WRITE, 1, 8'd255, {2'b00, REG_IRQ_ENABLE}, 32'h4);
    drain();
    expect_last(RSP_OK);
    apb_read_reg(REG_IRQ_ENABLE, rdata);
    if (rdata !== 32'h3) fail("retry after the wrap was executed");
    cmd(OP_REG_READ, 0, 0, {2'b00, REG_SEQ_STATE});
    drain();
    if (last_response.words[0] !== 32'h101) fail("SEQ_STATE after the wrap");
    cmd(OP_REG_WRITE, 1, 8'd0, {2'b00, REG_IRQ_ENABLE}, 32'h5);
    drain();
    expect_last(RSP_SEQ_ERR, 12'h001);

    // bring the sequence to 255 again, execute 255, reset, retry
    while (seq_expected != 8'd255) begin
      reg_write(REG_IRQ_ENABLE, 32'($urandom));
      drain();
    end
    cmd(OP_REG_WRITE, 1, 8'd255, {2'b00, REG_IRQ_ENABLE}, 32'h3);
    drain();
    expect_last(RSP_OK);
    reset_hub();
    cmd(OP_REG_WRITE, 1, 8'd255, {2'b00, REG_IRQ_ENABLE}, 32'h3);
    drain();
    expect_last(RSP_SEQ_ERR, 12'h000);
    apb_read_reg(REG_IRQ_ENABLE, rdata);
    if (rdata !== 32'h0) fail("retry after a reset was executed");
    cmd(OP_REG_WRITE, 1, 8'd0, {2'b00, REG_IRQ_ENABLE}, 32'h3);
    drain();
    expect_last(RSP_OK);
  endtask

  task automatic test_rejects();
    seq_t s;
    command_t c;
    // lengths, payload beyond what is needed is read and ignored
    cmd(OP_PING, 1, 0, 0);
    drain();
    expect_last(RSP_BAD_LEN);
    cmd(OP_PING, 2, 0, 0);
    drain();
    expect_last(RSP_BAD_LEN);
    cmd(OP_REG_READ, 2, 0, {2'b00, REG_ID});
    drain();
    expect_last(RSP_BAD_LEN);
    s = seq_expected;
    cmd(OP_REG_WRITE, 0, s, {2'b00, REG_IRQ_ENABLE});
    drain();
    expect_last(RSP_BAD_LEN);
    cmd(OP_REG_WRITE, 3, s, {2'b00, REG_IRQ_ENABLE}, 32'h1);
    drain();
    expect_last(RSP_BAD_LEN);
    if (seq_expected !== s) fail("BAD_LEN advanced the sequence");

    // undefined opcodes
    for (int op = 6; op < 16; op++) begin
      cmd(4'(op), 4'(op % 9), seq_expected, 0, 32'h0);
      drain();
      expect_last(RSP_BAD_OPCODE);
    end
    if (seq_expected !== s) fail("BAD_OPCODE advanced the sequence");

    // addresses
    cmd(OP_REG_READ, 0, 0, 12'h002);
    drain();
    expect_last(RSP_BAD_ADDR);
    cmd(OP_REG_READ, 0, 0, {2'b00, (NUM_MEMS < 16) ? REG_LIVE0 + 10'(NUM_MEMS) : 10'h040});
    drain();
    expect_last(RSP_BAD_ADDR);
    cmd(OP_REG_READ, 0, 0, {2'b01, REG_ID});
    drain();
    expect_last(RSP_BAD_ADDR);
    cmd(OP_REG_WRITE, 1, seq_expected, {2'b10, REG_IRQ_ENABLE}, 32'h1);
    drain();
    expect_last(RSP_BAD_ADDR);
    if (seq_expected !== s + 1) fail("an executed BAD_ADDR write did not advance the sequence");
    cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_LIVE0}, 32'h1);
    drain();
    expect_last(RSP_BAD_ADDR);
    cmd(OP_REG_WRITE, 1, seq_expected, 12'h3ff, 32'h1);
    drain();
    expect_last(RSP_BAD_ADDR);

    // no route, and bad packets that get no answer
    c = make_cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_IRQ_ENABLE}, 32'h1);
    c.no_route = 1;
    c.hdr.hop = 4'd7;
    send(c);
    drain();
    expect_last(RSP_NO_ROUTE, 12'h007);
    c.end_bad = 1;
    send(c);
    c.no_route = 0;
    send(c);
    c.lone = 1;
    send(c);
    cmd(OP_PING, 0, 0, 0);
    drain();
    expect_last(RSP_OK);
    if (last_response.body != 2) fail("ping length");
  endtask

  task automatic test_irq_w1c();
    logic [31:0] rdata;
    bit err;
    // raise every status bit
    @(posedge clk);
    irq_events <= '1;
    @(posedge clk);
    irq_events <= '0;
    apb_write_reg(REG_IRQ_ENABLE, 32'h1f);
    if (!irq) fail("irq with every bit enabled");
    // clear all while bits 1 and 4 fire in the cycle the write is granted
    fork
      apb_write_reg(REG_IRQ_STATUS, 32'h1f);
      begin
        repeat (2) @(posedge clk);
        irq_events <= 5'b00010;
        link_event <= 1'b1;
        @(posedge clk);
        irq_events <= '0;
        link_event <= 1'b0;
      end
    join
    apb_read_reg(REG_IRQ_STATUS, rdata);
    if (rdata !== 32'h12) fail($sformatf("irq status after w1c with events is %02h", rdata));
    if (!irq) fail("irq dropped with events pending");
    apb_write_reg(REG_IRQ_STATUS, 32'h12);
    if (irq) fail("irq after clearing every bit");
    apb(0, REG_IRQ_STATUS, 0, rdata, err);
    if (rdata !== 0) fail("irq status not clear");
    apb_write_reg(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counter_clear();
    logic [31:0] rdata;
    int unsigned pulses = 0;
    fork
      apb_write_reg(REG_LINK_CTRL, 32'h0000_0103);
      repeat (8) begin
        @(posedge clk);
        if (counters_clear) pulses++;
      end
    join
    if (pulses != 1) fail($sformatf("counter clear pulsed %0d cycles", pulses));
    apb_read_reg(REG_LINK_CTRL, rdata);
    if (rdata !== 32'h3) fail("LINK_CTRL reads the clear bit");
    reg_write(REG_LINK_CTRL, 32'h100);
    drain();
    expect_last(RSP_OK);
    apb_read_reg(REG_LINK_CTRL, rdata);
    if (rdata !== 32'h0) fail("LINK_CTRL after the packet clear");
    // start pulse from BOOT_CTRL
    apb_write_reg(REG_BOOT_CTRL, 32'h0000_0c13);
    apb_read_reg(REG_BOOT_CTRL, rdata);
    if (rdata !== 32'h0000_0c11) fail($sformatf("BOOT_CTRL reads %08h", rdata));
  endtask

  task automatic test_record_load();
    logic [31:0] rdata;
    int unsigned last = NUM_MEMS - 1;
    logic [15:0] row_mask = 16'((1 << ROW_W) - 1);
    @(posedge clk);
    for (int i = 0; i < NUM_MEMS; i++) begin
      record_state_in[i] <= 3'(i);
      record_row_in[i]   <= 16'hfe00 | 16'(i);
    end
    record_load <= 1'b1;
    @(posedge clk);
    record_load <= 1'b0;
    apb_read_reg(REG_RECORD0 + 10'(last), rdata);
    if (rdata !== {16'(row_mask & (16'hfe00 | 16'(last))), 13'd0, 3'(last)})
      fail($sformatf("record after load reads %08h", rdata));
    apb_write_reg(REG_RECORD0 + 10'(last), 32'hffff_0004);
    apb_read_reg(REG_RECORD0 + 10'(last), rdata);
    if (rdata !== {row_mask, 16'h0004}) fail($sformatf("record row width, reads %08h", rdata));
  endtask

  // a read granted just before a reset completes at the first reset edge, and
  // PREADY is low from that edge on; with first_access the next transfer is
  // set up in the first cycle after reset
  task automatic test_apb_reset(int unsigned cycles = 5, bit first_access = 0);
    logic [31:0] rdata;
    bit err;
    int unsigned late = 0;
    fork
      apb_read_reg(REG_MARCH_LEN, rdata);
      begin
        repeat (3) @(posedge clk);
        if (!apb_req || pkt_req) fail("apb read not granted before the reset");
        reset_begin();
      end
    join
    if (rst_n || apb_waits != 1) fail("apb read did not complete at the reset edge");
    repeat (cycles - 1) begin
      @(posedge clk);
      if (pready !== 1'b0) late++;
    end
    if (late != 0) fail("PREADY high in reset");
    reset_change(1'b1);
    if (!first_access) return;
    apb_setup(0, REG_MARCH_LEN, 0);
    @(posedge clk);
    if (pready !== 1'b0) fail("PREADY high in the first cycle after reset");
    apb_finish(rdata, err);
    if (rdata !== 32'(MARCH_C_MINUS_LEN) || err)
      fail($sformatf("first-cycle apb read of MARCH_LEN gave %08h error %0b", rdata, err));
  endtask

  // shift commands

  function automatic logic [11:0] chunk_arg(bit bank, int unsigned chunk);
    logic [11:0] arg = '0;
    arg[ARG_BANK_BIT] = bank;
    arg[ARG_CHUNK_W-1:0] = 4'(chunk);
    return arg;
  endfunction

  function automatic logic [11:0] commit_arg(bit bank, int unsigned seg, bit capture);
    logic [11:0] arg = '0;
    arg[ARG_SEG_W-1:0] = 6'(seg);
    arg[ARG_COMMIT_BANK_BIT] = bank;
    arg[ARG_CAPTURE_BIT] = capture;
    return arg;
  endfunction

  task automatic shift_load(bit bank, int unsigned chunk, bit end_bad = 0);
    command_t c = make_cmd(OP_SHIFT_LOAD, 8, 8'($urandom), chunk_arg(bank, chunk), $urandom);
    c.end_bad = end_bad;
    send(c);
  endtask

  task automatic shift_read(bit bank, int unsigned chunk);
    cmd(OP_SHIFT_READ, 0, 8'($urandom), chunk_arg(bank, chunk));
  endtask

  task automatic shift_commit(bit bank, int unsigned seg, int unsigned length, bit capture = 0,
                              int seq_offset = 0);
    cmd(OP_SHIFT_COMMIT, 1, seq_expected + 8'(seq_offset), commit_arg(bank, seg, capture),
        {$urandom_range(16'hffff), 3'b000, 13'(length)});
  endtask

  task automatic commit_idle();
    int unsigned n = 0;
    while (commit_busy && n < 10_000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 10_000) fail("commit engine stays busy");
    repeat (2) @(posedge clk);
  endtask

  task automatic load_chunks(bit bank, int unsigned count);
    for (int chunk = 0; chunk < count; chunk++) begin
      shift_load(bank, chunk);
      drain();
      expect_last(RSP_OK);
    end
  endtask

  // every code of the three shift commands, with retries and the review cases
  task automatic test_shift_codes();
    seq_t s;
    int unsigned seen_starts;
    reset_hub();
    pwr_good <= 1'b1;

    // nothing loaded or captured yet
    shift_read(0, 0);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 0, 256);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 0, 256, 0, -1);
    drain();
    expect_last(RSP_NOT_READY);
    cmd(OP_SHIFT_LOAD, 7, 0, chunk_arg(0, 0));
    drain();
    expect_last(RSP_BAD_LEN);
    cmd(OP_SHIFT_READ, 1, 0, chunk_arg(0, 0));
    drain();
    expect_last(RSP_BAD_LEN);
    s = seq_expected;
    cmd(OP_SHIFT_COMMIT, 0, s, commit_arg(0, 0, 0));
    drain();
    expect_last(RSP_BAD_LEN);
    if (seq_expected !== s) fail("a commit of wrong length advanced the sequence");
    shift_commit(0, 0, 256, 0, 2);
    drain();
    expect_last(RSP_SEQ_ERR, {4'h0, seq_expected});

    // argument checks in order
    load_chunks(0, 2);
    shift_commit(0, NUM_SEGS, 256);
    drain();
    expect_last(RSP_BAD_ADDR);
    shift_commit(0, 0, 0);
    drain();
    expect_last(RSP_BAD_LEN);
    shift_commit(0, 0, MAX_SHIFT_BITS + 1);
    drain();
    expect_last(RSP_BAD_LEN);
    pwr_good <= 1'b0;
    shift_commit(0, 0, 256);
    drain();
    expect_last(RSP_NO_POWER);
    shift_commit(0, 0, 256, 0, -1);
    drain();
    expect_last(RSP_NO_POWER);
    pwr_good <= 1'b1;
    shift_commit(0, 0, 513);
    drain();
    expect_last(RSP_NOT_READY);

    // an accepted commit; while it runs a second commit is BUSY and stays unexecuted (DR4),
    // and a load or read of its bank is BUSY and leaves the bank alone (DR2)
    seen_starts = starts;
    shift_commit(0, 3, 500, 1);
    drain();
    expect_last(RSP_OK);
    if (!commit_busy) fail("commit engine idle after an accepted commit");
    s = seq_expected;
    shift_commit(1, 1, 8);
    drain();
    expect_last(RSP_BUSY);
    if (seq_expected !== s) fail("BUSY advanced the sequence");
    shift_load(0, 1);
    drain();
    expect_last(RSP_BUSY);
    shift_read(0, 0);
    drain();
    expect_last(RSP_BUSY);
    shift_read(1, 0);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 3, 500, 1, -1);
    drain();
    expect_last(RSP_OK);
    if (!commit_busy) fail("the directed commit ended too early");
    commit_idle();
    shift_commit(0, 3, 500, 1, -1);
    drain();
    expect_last(RSP_OK);
    if (starts != seen_starts + 1) fail("a retried commit started the engine again");
    shift_commit(1, 1, 8);
    drain();
    expect_last(RSP_NOT_READY);

    // captured data, and the valid bits an accepted commit cleared (R1)
    shift_read(0, 0);
    drain();
    expect_last(RSP_OK);
    shift_read(0, 1);
    drain();
    expect_last(RSP_OK);
    shift_read(0, 2);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 3, 8);
    drain();
    expect_last(RSP_NOT_READY);

    // a load that ends bad changes nothing (R2)
    shift_load(0, 0, 1);
    shift_load(0, 1, 1);
    shift_read(0, 1);
    drain();
    expect_last(RSP_OK);

    // a read held in the response queue keeps its data from a later load (DR3)
    rsp_ready_pct = 0;
    shift_read(0, 1);
    shift_load(0, 1);
    repeat (200) @(posedge clk);
    if (read_pending[0] !== 1'b1) fail("no pending read while the response is held");
    rsp_ready_pct = 100;
    drain();
    expect_last(RSP_OK);
    shift_read(0, 1);
    drain();
    expect_last(RSP_NOT_READY);

    // two loads of one bank behind a held response queue (L1)
    rsp_ready_pct = 0;
    cmd_gap_max = 0;
    cmd(OP_PING, 0, 0, 0);
    cmd(OP_PING, 0, 1, 0);
    shift_load(0, 0);
    shift_load(0, 1);
    shift_load(0, 0);
    repeat (300) @(posedge clk);
    rsp_ready_pct = 100;
    drain();
    expect_last(RSP_OK);
    shift_commit(0, 7, 512);
    drain();
    expect_last(RSP_OK);
    commit_idle();
    shift_read(0, 1);
    drain();
    expect_last(RSP_OK);

    // a stopped commit: ABORTED until a load, and the bank must be loaded again (R1)
    load_chunks(1, CHUNKS_PER_BANK);
    shift_commit(1, NUM_SEGS - 1, MAX_SHIFT_BITS);
    drain();
    expect_last(RSP_OK);
    // the other bank loads at line rate beside the commit
    load_chunks(0, 2);
    repeat (300) @(posedge clk);
    if (!commit_busy) fail("long commit ended before the stop");
    @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    commit_idle();
    shift_abort(1);
    shift_read(1, 0);
    drain();
    expect_last(RSP_ABORTED);
    shift_commit(1, 0, 8);
    drain();
    expect_last(RSP_NOT_READY);
    shift_load(1, 0);
    drain();
    expect_last(RSP_OK);
    shift_read(1, 0);
    drain();
    expect_last(RSP_NOT_READY);

    // a whole bank
    load_chunks(1, CHUNKS_PER_BANK);
    shift_commit(1, 2, MAX_SHIFT_BITS, 1);
    drain();
    expect_last(RSP_OK);
    commit_idle();
    for (int chunk = 0; chunk < CHUNKS_PER_BANK; chunk += 5) begin
      shift_read(1, chunk);
      drain();
      expect_last(RSP_OK);
    end
    if (updates_checked == 0) fail("no segment update was checked");
  endtask

  // resets inside a load, a copy and a commit
  task automatic test_shift_reset();
    int unsigned n;
    pwr_good <= 1'b1;
    load_chunks(0, 1);

    // mid-load
    shift_load(0, 0);
    n = 0;
    while (!(cmd_valid && cmd_ready && cmd_flit.kind == KIND_BODY) || n++ < 3) @(posedge clk);
    reset_hub();
    shift_read(0, 0);
    drain();
    expect_last(RSP_NOT_READY);

    // mid-copy
    load_chunks(0, 1);
    shift_load(0, 1);
    @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD));
    repeat (7) @(posedge clk);
    reset_hub();
    shift_commit(0, 0, 8);
    drain();
    expect_last(RSP_NOT_READY);

    // mid-commit
    load_chunks(0, 8);
    shift_commit(0, 4, 2048, 0);
    drain();
    expect_last(RSP_OK);
    repeat (400) @(posedge clk);
    reset_hub();
    load_chunks(0, 1);
    shift_commit(0, 4, 40);
    drain();
    expect_last(RSP_OK);
    commit_idle();
    shift_read(0, 0);
    drain();
    expect_last(RSP_OK);
  endtask

  // shift commands waiting at the first cycle after reset
  task automatic test_shift_first_cycle();
    command_t c;
    reset_begin();
    repeat (2) @(posedge clk);
    c = make_cmd(OP_SHIFT_LOAD, 8, 0, chunk_arg(1, 0), $urandom);
    queue_packet(c);
    queue_packet(make_cmd(OP_SHIFT_READ, 0, 0, chunk_arg(1, 0)));
    @(posedge clk);
    reset_change(1'b1);
    if (!cmd_valid) fail("first-cycle shift packet is not presented");
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(1, 0, 100);
    drain();
    expect_last(RSP_OK);
    commit_idle();
  endtask

  // the chunk a length first covers, commits of the two banks back to back, and
  // stops in the first and in the last cycle of a commit
  task automatic test_shift_corners();
    int unsigned seen_starts;
    pwr_good <= 1'b1;

    load_chunks(0, CHUNKS_PER_BANK - 1);
    shift_commit(0, 5, 3841);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 5, 3840, 1);
    drain();
    expect_last(RSP_OK);
    load_chunks(1, CHUNKS_PER_BANK);
    commit_idle();
    seen_starts = starts;
    shift_commit(1, 6, MAX_SHIFT_BITS);
    drain();
    expect_last(RSP_OK);
    shift_commit(1, 6, MAX_SHIFT_BITS, 0, -1);
    drain();
    expect_last(RSP_OK);
    shift_read(0, 14);
    drain();
    expect_last(RSP_OK);
    shift_read(0, 15);
    drain();
    expect_last(RSP_NOT_READY);
    commit_idle();
    if (starts != seen_starts + 1) fail("a retried commit started the engine again");

    // stop in the cycle the commit engine starts
    load_chunks(0, 1);
    shift_commit(0, 7, 1, 1);
    while (!commit_start) @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    drain();
    commit_idle();
    shift_abort(0);
    shift_read(0, 0);
    drain();
    expect_last(RSP_ABORTED);

    // stop in the done cycle
    load_chunks(0, 1);
    shift_commit(0, 7, 1, 1);
    while (!commit_done) @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    drain();
    shift_read(0, 0);
    drain();
    expect_last(RSP_OK);
    shift_read(1, 15);
    drain();
    expect_last(RSP_OK);
  endtask

  // a commit with a given sequence number, for retries across a busy bit
  task automatic commit_seq(bit bank, int unsigned seg, int unsigned length, bit capture,
                            seq_t seq);
    cmd(OP_SHIFT_COMMIT, 1, seq, commit_arg(bank, seg, capture),
        {$urandom_range(16'hffff), 3'b000, 13'(length)});
  endtask

  function automatic seq_t seq_after(seq_t seq);
    return (seq == 8'd255) ? 8'd1 : seq + 8'd1;
  endfunction

  task automatic wait_commit_start();
    int unsigned n = 0;
    while (!commit_start && n < 5000) begin
      @(negedge clk);
      n++;
    end
    if (n >= 5000) fail("no commit start");
  endtask

  // segment busy inputs: the named segment's bit refuses a commit with BUSY and
  // changes nothing, other bits do not matter, and the bit counts only when the
  // commit is accepted
  task automatic test_segment_busy();
    seq_t s;
    int unsigned seen_starts;
    int unsigned seen_updates;
    int unsigned seen_aborts;
    int unsigned refused = 0;
    int unsigned taken = 0;
    pwr_good <= 1'b1;
    commit_idle();
    load_chunks(0, 2);

    // named segment busy
    @(negedge clk);
    seg_busy_set = '0;
    seg_busy_set[3] = 1'b1;
    s = seq_expected;
    seen_starts = starts;
    commit_seq(0, 3, 300, 1, s);
    drain();
    expect_last(RSP_BUSY);
    if (seq_expected !== s) fail("a commit to a busy segment advanced the sequence");
    if (starts != seen_starts || commit_busy) fail("a commit to a busy segment started");

    // busy comes before the length, power and readiness checks
    commit_seq(0, 3, 0, 0, s);
    drain();
    expect_last(RSP_BUSY);
    commit_seq(0, 3, MAX_SHIFT_BITS + 1, 0, s);
    drain();
    expect_last(RSP_BUSY);
    commit_seq(0, 3, 600, 0, s);
    drain();
    expect_last(RSP_BUSY);
    pwr_good <= 1'b0;
    commit_seq(0, 3, 300, 0, s);
    drain();
    expect_last(RSP_BUSY);
    pwr_good <= 1'b1;
    if (seq_expected !== s) fail("a commit to a busy segment advanced the sequence");

    // and after the segment range, which is executed
    @(negedge clk);
    seg_busy_set = '1;
    commit_seq(0, NUM_SEGS, 300, 0, s);
    drain();
    expect_last(RSP_BAD_ADDR);
    if (seq_expected !== seq_after(s)) fail("BAD_ADDR beside busy bits left the sequence");
    s = seq_expected;
    commit_seq(0, (1 << ARG_SEG_W) - 1, 300, 0, s);
    drain();
    expect_last(RSP_BAD_ADDR);
    if (seq_expected !== seq_after(s)) fail("BAD_ADDR beside busy bits left the sequence");

    // every other segment busy; the refused commits left the bank valid
    @(negedge clk);
    seg_busy_set[3] = 1'b0;
    s = seq_expected;
    seen_starts = starts;
    seen_updates = updates_checked;
    commit_seq(0, 3, 300, 1, s);
    drain();
    expect_last(RSP_OK);
    if (seq_expected !== seq_after(s)) fail("an accepted commit left the sequence");
    commit_idle();
    drain();
    if (starts != seen_starts + 1 || updates_checked != seen_updates + 1)
      fail("the commit beside other busy segments did not run exactly once");

    // a refusal keeps the captured flag and the valid bits of its bank
    @(negedge clk);
    seg_busy_set = '0;
    seg_busy_set[3] = 1'b1;
    commit_seq(0, 3, 300, 1, seq_expected);
    drain();
    expect_last(RSP_BUSY);
    shift_read(0, 1);
    drain();
    expect_last(RSP_OK);

    // refused twice, then taken with the same number once the bit falls; a later
    // retry gets the cached answer even with the bit high again
    load_chunks(1, 1);
    @(negedge clk);
    seg_busy_set = '0;
    seg_busy_set[5] = 1'b1;
    s = seq_expected;
    seen_starts = starts;
    seen_updates = updates_checked;
    commit_seq(1, 5, 100, 1, s);
    drain();
    expect_last(RSP_BUSY);
    commit_seq(1, 5, 100, 1, s);
    drain();
    expect_last(RSP_BUSY);
    if (seq_expected !== s) fail("a commit to a busy segment advanced the sequence");
    @(negedge clk);
    seg_busy_set[5] = 1'b0;
    commit_seq(1, 5, 100, 1, s);
    drain();
    expect_last(RSP_OK);
    if (seq_expected !== seq_after(s)) fail("the retry after the bit fell left the sequence");
    @(negedge clk);
    seg_busy_set[5] = 1'b1;
    commit_seq(1, 5, 100, 1, s);
    drain();
    expect_last(RSP_OK);
    commit_idle();
    drain();
    if (seq_expected !== seq_after(s)) fail("a cached retry advanced the sequence");
    if (starts != seen_starts + 1) fail("the retried commit did not run exactly once");
    if (updates_checked != seen_updates + 1) fail("the retried commit did not update exactly once");
    shift_read(1, 0);
    drain();
    expect_last(RSP_OK);

    // the bit rises in the cycle after the commit is accepted
    load_chunks(0, 1);
    @(negedge clk);
    seg_busy_set = '0;
    seen_starts = starts;
    seen_updates = updates_checked;
    seen_aborts = aborts;
    commit_seq(0, 9, 200, 1, seq_expected);
    wait_commit_start();
    seg_busy_set[9] = 1'b1;
    drain();
    expect_last(RSP_OK);
    commit_idle();
    drain();
    if (aborts != seen_aborts) fail("a busy bit rising under a running commit stopped it");
    if (starts != seen_starts + 1 || updates_checked != seen_updates + 1)
      fail("a busy bit rising under a running commit disturbed it");
    shift_read(0, 0);
    drain();
    expect_last(RSP_OK);

    // a bit that changes in every cycle counts only in the cycle of the decision
    segment_flicker = 1;
    for (int n = 0; n < 24; n++) begin
      load_chunks(1, 1);
      shift_commit(1, FLICKER_SEG, 40, n[0]);
      drain();
      if (last_response.hdr.code == RSP_BUSY) refused++;
      else if (last_response.hdr.code == RSP_OK) taken++;
      else fail($sformatf("commit to a flickering segment answered %0d", last_response.hdr.code));
      commit_idle();
    end
    segment_flicker = 0;
    if (refused == 0 || taken == 0)
      fail($sformatf("flickering segment: %0d refused, %0d taken", refused, taken));

    // busy bit and running commit engine together
    load_chunks(1, 1);
    @(negedge clk);
    seg_busy_set = '0;
    commit_seq(1, 6, 256, 0, seq_expected);
    wait_commit_start();
    seg_busy_set[7] = 1'b1;
    s = seq_expected;
    commit_seq(0, 7, 32, 0, s);
    drain();
    expect_last(RSP_BUSY);
    if (seq_expected !== s) fail("a commit beside a running one advanced the sequence");
    commit_idle();
    @(negedge clk);
    seg_busy_set = '0;
  endtask

  // a second commit to the controller's segment arriving at each cycle around the
  // first one's update pulse: BUSY, or run whole once the controller is idle
  task automatic test_segment_busy_window();
    int unsigned shifts;
    int unsigned refused = 0;
    int unsigned taken = 0;
    pwr_good <= 1'b1;
    companion_hold = 6;
    for (int delay = 0; delay < 16; delay++) begin
      commit_idle();
      load_chunks(0, 1);
      load_chunks(1, 1);
      while (companion_left != 0) @(negedge clk);
      shift_commit(0, COMPANION_SEG, 64, 1);
      shifts = 0;
      while (shifts < 56) begin
        @(negedge clk);
        if (seg_shift && seg_sel[COMPANION_SEG]) shifts++;
      end
      repeat (delay) @(negedge clk);
      commit_seq(1, COMPANION_SEG, 64, 1, seq_expected);
      drain();
      if (trace) $display("delay %0d: code %0d", delay, last_response.hdr.code);
      if (last_response.hdr.code == RSP_BUSY) refused++;
      else if (last_response.hdr.code == RSP_OK) taken++;
      else fail($sformatf("second commit answered %0d", last_response.hdr.code));
    end
    commit_idle();
    drain();
    companion_hold = 0;
    if (refused == 0 || taken == 0)
      fail($sformatf("second commits: %0d refused, %0d taken", refused, taken));
    $display("second commits around the update: %0d refused, %0d taken", refused, taken);
  endtask

  // cut is -2 for a lone bad end, -1 for a stomped trailer, or the payload flits sent
  task automatic send_bad(command_t c, int cut);
    c.end_bad = 1;
    c.lone = cut == -2;
    c.cut = (cut == -2) ? -1 : cut;
    send(c);
  endtask

  // every kind of bad packet that a good end would have executed, sent against
  // live flags and sequence state and beside a running, ending and stopped commit
  task automatic bad_burst(bit bank, int unsigned chunk, bit commit_bank);
    command_t c;
    for (int cut = -2; cut <= 0; cut++) begin
      send_bad(make_cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_IRQ_ENABLE}, 32'h1a), cut);
      send_bad(make_cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_BOOT_CTRL}, 32'h0c12), cut);
      c = make_cmd(OP_SHIFT_COMMIT, 1, seq_expected, commit_arg(commit_bank, 0, 1), 32'd200);
      send_bad(c, cut);
      send_bad(make_cmd(OP_SHIFT_READ, 0, 8'($urandom), chunk_arg(bank, chunk)), cut);
    end
    c = make_cmd(OP_SHIFT_LOAD, 8, 8'($urandom), chunk_arg(bank, chunk), $urandom);
    send_bad(c, 0);
    send_bad(c, 3);
    send_bad(c, 7);
    send_bad(c, -1);
  endtask

  task automatic test_bad_packets();
    logic [31:0] rdata;
    seq_t s;
    int unsigned seen_starts;
    pwr_good <= 1'b1;
    apb_write_reg(REG_IRQ_ENABLE, 32'h5);
    load_chunks(0, 2);
    s = seq_expected;
    seen_starts = starts;

    // idle hub: the loads name chunk 2, so a later commit of 768 bits finds it not valid
    bad_burst(0, 2, 0);
    drain();
    if (seq_expected !== s || starts != seen_starts) fail("a bad packet advanced the sequence");
    apb_read_reg(REG_IRQ_ENABLE, rdata);
    if (rdata !== 32'h5) fail("a bad packet wrote IRQ_ENABLE");
    apb_read_reg(REG_BOOT_CTRL, rdata);
    if (rdata[12:8] !== 5'd20) fail("a bad packet wrote BOOT_CTRL");
    shift_commit(0, 0, 768);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(0, 1, 512, 1);
    drain();
    expect_last(RSP_OK);

    // captured bank: a good load would clear its valid bits
    commit_idle();
    bad_burst(0, 0, 0);
    drain();
    shift_read(0, 1);
    drain();
    expect_last(RSP_OK);

    // a commit ends while the bad packets arrive
    load_chunks(1, 1);
    cmd_gap_max = 6;
    shift_commit(1, 2, 40);
    drain();
    expect_last(RSP_OK);
    bad_burst(0, 3, 1);
    drain();
    cmd_gap_max = 0;
    commit_idle();
    shift_read(1, 0);
    drain();
    expect_last(RSP_OK);
    shift_read(0, 3);
    drain();
    expect_last(RSP_NOT_READY);

    // a commit is stopped while a bad load arrives
    load_chunks(1, 1);
    shift_commit(1, 3, MAX_SHIFT_BITS / 2);
    drain();
    expect_last(RSP_NOT_READY);
    shift_commit(1, 3, 200);
    drain();
    expect_last(RSP_OK);
    cmd_gap_max = 4;
    send_bad(make_cmd(OP_SHIFT_LOAD, 8, 8'($urandom), chunk_arg(0, 3), $urandom), -1);
    @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_BODY));
    @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    bad_burst(0, 0, 1);
    drain();
    cmd_gap_max = 0;
    commit_idle();
    shift_abort(1);
    shift_read(1, 0);
    drain();
    expect_last(RSP_ABORTED);
    if (aborts == 0) fail("no commit was stopped beside a bad packet");
    apb_read_reg(REG_IRQ_ENABLE, rdata);
    if (rdata !== 32'h5) fail("a bad packet wrote IRQ_ENABLE");
  endtask

  // resets of 1, 2 and 3 cycles, or of +reset_cycles alone, while a command is
  // decoded, a response is sent, a load is copied into its chunk, a commit
  // shifts and an apb read completes, each with accesses in the first cycle
  // after it
  task automatic test_reset_short();
    int unsigned n;
    pwr_good <= 1'b1;
    for (int cycles = shortest_reset; cycles <= longest_reset; cycles++) begin
      // a register write cut after its header
      reg_write(REG_MARCH_LEN, 32'h3);
      @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_HEAD));
      test_first_cycle(cycles);
      if (march_len !== 4'(MARCH_C_MINUS_LEN)) fail("register write cut by reset took effect");

      // a ping answer held by the link after its first payload word
      rsp_ready_pct = 25;
      cmd(OP_PING, 0, 8'($urandom), 12'h0);
      n = 0;
      while (!(in_response && got.body >= 1) && n++ < 2000) @(posedge clk);
      if (!in_response) fail("no response under way at the reset");
      rsp_ready_pct = 100;
      test_first_cycle(cycles);

      // a good load whose landing slot is still being copied
      load_chunks(0, 1);
      shift_load(0, 1);
      @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD));
      repeat (2) @(posedge clk);
      test_first_cycle(cycles);
      shift_commit(0, 0, 8);
      drain();
      expect_last(RSP_NOT_READY);

      // a commit in mid-shift
      load_chunks(1, 2);
      shift_commit(1, 5, 500);
      drain();
      expect_last(RSP_OK);
      n = 0;
      while (!seg_shift && n++ < 2000) @(posedge clk);
      repeat (50 * cycles) @(posedge clk);
      if (!commit_busy || !seg_shift) fail("commit not shifting at the reset");
      test_first_cycle(cycles);
      if (commit_busy) fail("commit engine busy after reset");
      shift_commit(1, 5, 40);
      drain();
      expect_last(RSP_NOT_READY);

      // an apb read in its access phase
      test_apb_reset(cycles, 1);
      drain();
    end
    if (pkt_acc_q.size() != 0) fail($sformatf("%0d register accesses left over", pkt_acc_q.size()));
    if (apb_pred_q.size() != 0) fail("apb predictions left over");
    if (cmd_q.size() != 0) fail($sformatf("%0d commands without a response", cmd_q.size()));
  endtask

  // cases met by the last reset edge
  typedef enum int {
    EDGE_STALLED_FLIT,
    EDGE_HELD_REQUEST,
    EDGE_GOOD_END,
    EDGE_HELD_FLIT,
    EDGE_STAGE_WAIT,
    EDGE_CHUNK_PUSH,
    EDGE_COMMIT_START,
    EDGE_COMMIT_STAGE,
    EDGE_APB_ACCESS,
    EDGE_CASES
  } edge_case_e;

  int unsigned edge_hits[EDGE_CASES];
  bit edge_sweep = 0;
  bit chunk_reads = 0;

  always @(posedge clk) begin
    if (edge_sweep && !rst_n) begin
      if (cmd_valid && !cmd_ready) edge_hits[EDGE_STALLED_FLIT]++;
      if (req_valid && !req_ready) edge_hits[EDGE_HELD_REQUEST]++;
      if (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD && !cmd_no_route)
        edge_hits[EDGE_GOOD_END]++;
      if (rsp_valid && !rsp_ready) edge_hits[EDGE_HELD_FLIT]++;
      if (resp_stage_req && !resp_stage_grant) edge_hits[EDGE_STAGE_WAIT]++;
      if (chunk_reads && req_valid && req_ready && req_code == RSP_OK)
        edge_hits[EDGE_CHUNK_PUSH]++;
      if (commit_start) edge_hits[EDGE_COMMIT_START]++;
      if (shift_stage_req) edge_hits[EDGE_COMMIT_STAGE]++;
      if (psel && penable && !pready) edge_hits[EDGE_APB_ACCESS]++;
    end
  end

  // a reset low at the next rising edge alone, then a register read
  task automatic edge_reset();
    reset_begin();
    @(posedge clk);
    reset_change(1'b1);
    rsp_ready_pct = 100;
    cmd(OP_REG_READ, 0, seq_expected, {2'b00, REG_ID});
    drain();
    expect_last(RSP_OK);
    if (last_response.words[0] !== id_value()) fail("read of ID after a one-edge reset");
  endtask

  task automatic test_reset_edges();
    int unsigned n;
    string missed;
    logic [31:0] rdata;
    pwr_good <= 1'b1;
    @(posedge clk);
    reset_hub();
    edge_sweep = 1;

    // responses held by the link
    for (int offset = 0; offset < 6; offset++) begin
      rsp_ready_pct = (offset < 3) ? 0 : 30;
      repeat (12) queue_packet(make_cmd(OP_PING, 0, 8'($urandom), 12'h0));
      n = 0;
      while (!(cmd_valid && !cmd_ready) && n++ < 1000) @(posedge clk);
      if (n >= 1000) fail("command stream never stalled");
      repeat (offset) @(posedge clk);
      edge_reset();
    end

    // the end of a good packet
    for (int length = 0; length <= 8; length += 4) begin
      for (int offset = 0; offset <= length + 1; offset++) begin
        if (length == 8) shift_load(0, 0);
        else if (length == 4) cmd(OP_REG_WRITE, 1, seq_expected, {2'b00, REG_IRQ_ENABLE}, 32'h5);
        else cmd(OP_REG_READ, 0, seq_expected, {2'b00, REG_MARCH_LEN});
        @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_HEAD));
        repeat (offset) @(posedge clk);
        edge_reset();
      end
    end

    // reads of a captured chunk
    for (int offset = 0; offset < 14; offset++) begin
      load_chunks(1, 1);
      shift_commit(1, 2, 64, 1);
      drain();
      expect_last(RSP_OK);
      commit_idle();
      rsp_ready_pct = (offset % 2 == 0) ? 100 : 50;
      chunk_reads = 1;
      shift_read(1, 0);
      @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD));
      repeat (offset) @(posedge clk);
      edge_reset();
      chunk_reads = 0;
    end

    // commit start and shift
    for (int offset = 0; offset < 24; offset++) begin
      load_chunks(0, 1);
      shift_commit(0, 3, 64);
      @(posedge clk iff (cmd_valid && cmd_ready && cmd_flit.kind == KIND_END_GOOD));
      repeat (offset) @(posedge clk);
      edge_reset();
      commit_idle();
    end

    // apb access phase held through the reset, alone and against a packet
    for (int offset = 0; offset < 8; offset++) begin
      fork
        apb_read_reg(REG_MARCH_LEN, rdata);
        begin
          if (offset >= 4) cmd(OP_REG_READ, 0, seq_expected, {2'b00, REG_IRQ_ENABLE});
          @(posedge clk);
          repeat (offset % 4) @(posedge clk);
          edge_reset();
        end
      join
      if (rdata !== 32'(MARCH_C_MINUS_LEN))
        fail($sformatf("apb read of MARCH_LEN across a one-edge reset gave %08h", rdata));
      drain();
    end

    edge_sweep = 0;
    missed = "";
    for (int i = 0; i < EDGE_CASES; i++) begin
      edge_case_e which = edge_case_e'(i);
      $display("reset edges at %s: %0d", which.name(), edge_hits[i]);
      if (edge_hits[i] == 0) missed = {missed, " ", which.name()};
    end
    if (missed != "") fail({"no reset edge at", missed});
    if (pkt_acc_q.size() != 0) fail($sformatf("%0d register accesses left over", pkt_acc_q.size()));
    if (apb_pred_q.size() != 0) fail("apb predictions left over");
    if (cmd_q.size() != 0) fail($sformatf("%0d commands without a response", cmd_q.size()));
  endtask

  int unsigned sent = 0;

  task automatic test_random();
    command_t c;
    int unsigned seen_segment_busy = segment_busy_answers;
    hw_noise = 1;
    stop_noise = 1;
    segment_noise = 1;
    companion_hold = 8;
    stop_traffic = 0;
    fork
      apb_background();
      begin
        for (sent = 0; sent < RANDOM_PACKETS; sent++) begin
          if (sent % 1000 == 0) begin
            cmd_gap_max   = $urandom_range(3);
            rsp_ready_pct = (sent % 2000 == 0) ? 30 : 90;
          end
          c = random_cmd();
          send(c);
        end
        stop_traffic = 1;
      end
      begin
        // resets in mid-traffic, mostly inside a packet
        for (int k = 1; k <= 3; k++) begin
          wait (sent >= k * RANDOM_PACKETS / 4);
          repeat ($urandom_range(20)) @(posedge clk);
          reset_hub($urandom_range(1, 4));
        end
      end
    join
    hw_noise = 0;
    stop_noise = 0;
    segment_noise = 0;
    companion_hold = 0;
    @(negedge clk);
    stop = 1'b0;
    seg_busy_set = '0;
    hw_idle();
    drain();
    if (segment_busy_answers < seen_segment_busy + 5)
      fail($sformatf("only %0d commits refused for a busy segment in the random test",
                     segment_busy_answers - seen_segment_busy));
  endtask


  initial begin
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    reset_at_edge = $test$plusargs("reset_at_edge");
    if ($value$plusargs("reset_cycles=%d", shortest_reset)) longest_reset = shortest_reset;
    void'($urandom(seed));
    cmd_flit = '0;
    cmd_valid = 0;
    cmd_no_route = 0;
    pwr_good = 1;
    seg_busy_set = '0;
    stop = 0;
    for (int seg = 0; seg < NUM_SEGS; seg++) begin
      for (int w = 0; w < SEG_LEN / 32; w++) begin
        seg_reg[seg][w*32+:32] = $urandom;
        seg_capture_value[seg][w*32+:32] = $urandom;
      end
    end
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    up_state = '0;
    dn_state = '0;
    up_counters = '0;
    dn_counters = '0;
    link_event = 0;
    irq_events = '0;
    seq_running = 0;
    seq_status = '0;
    live_state = '0;
    live_timeout = '0;
    live_row = '0;
    record_load = 0;
    record_state_in = '0;
    record_row_in = '0;
    engine_reset();

    if ($value$plusargs("test=%s", test_name) && test_name == "unit_engine_reset_edges") begin
      progress("one-edge resets");
      test_reset_edges();
      $display("responses %0d, dropped %0d, apb grants %0d", responses, dropped, apb_grants);
      $display("PASS %s", test_name);
      reported = 1;
      $finish;
    end else if (test_name == "unit_engine_reset_short") begin
      progress("short resets");
      test_reset_short();
      $display("responses %0d, dropped %0d, apb grants %0d", responses, dropped, apb_grants);
      $display("PASS %s", test_name);
      reported = 1;
      $finish;
    end else begin
      progress("first cycle");
      test_first_cycle();
      progress("collisions");
      test_collisions();
      progress("ping and apb");
      test_ping_apb();
      progress("retry");
      test_retry();
      progress("rejects");
      test_rejects();
      progress("irq w1c");
      test_irq_w1c();
      progress("counter clear");
      test_counter_clear();
      progress("record load");
      test_record_load();
      progress("apb and reset");
      test_apb_reset();
      progress("wrap and reset");
      test_wrap_and_reset();

      progress("first cycle");
      test_first_cycle();

      progress("shift codes");
      test_shift_codes();
      progress("shift resets");
      test_shift_reset();
      progress("shift first cycle");
      test_shift_first_cycle();
      progress("shift corners");
      test_shift_corners();
      progress("bad packets");
      test_bad_packets();
      progress("segment busy");
      test_segment_busy();
      progress("segment busy window");
      test_segment_busy_window();

      progress("random");
      test_random();

      if (pkt_acc_q.size() != 0)
        fail($sformatf("%0d register accesses left over", pkt_acc_q.size()));
      if (apb_pred_q.size() != 0) fail("apb predictions left over");
      if (cmd_q.size() != 0) fail($sformatf("%0d commands without a response", cmd_q.size()));
      if (seq_expected !== e_expected || seq_replay_valid !== e_replay_valid)
        fail("sequence state differs from the model");
      if (collisions < 10) fail($sformatf("only %0d apb collisions", collisions));
      if (w1c_event_hits == 0) fail("no w1c met an event");
      if (commits_ok < 10 || busy_answers < 10)
        fail($sformatf("only %0d accepted commits and %0d BUSY answers", commits_ok, busy_answers));

      $display("responses %0d, dropped %0d, apb grants %0d, collisions %0d, w1c hits %0d",
               responses, dropped, apb_grants, collisions, w1c_event_hits);
      $display("commits %0d, aborted %0d, segment updates checked %0d, BUSY answers %0d",
               commits_ok, aborts, updates_checked, busy_answers);
      $display("BUSY answers for a busy segment %0d", segment_busy_answers);
      for (int i = 0; i < 16; i++)
      if (code_count[i] != 0) $display("  code %0d: %0d", i, code_count[i]);
      $display("PASS tb_engine");
      reported = 1;
      $finish;
    end
  end

endmodule
