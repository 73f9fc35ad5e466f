`timescale 1ns / 1ps

// lengths, table and faults are set through configure(), not parameters, as in the segment bank
module sbr_domain
  import sbr_domain_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 32,
    parameter int unsigned MAX_LENGTH = 64
) (
    input  logic                  i_clk,
    input  logic                  i_wake,
    input  logic                  i_test_mode,
    input  logic                  i_scan_en,
    input  logic                  i_clk_en,
    input  logic [NUM_CHAINS-1:0] i_chain_si,
    output logic [NUM_CHAINS-1:0] o_chain_so
);

  localparam int unsigned HISTORY = 8;

  typedef logic [MAX_LENGTH-1:0] chain_t;

  // configuration, copied from the description
  int unsigned length[NUM_CHAINS];
  int unsigned offset[NUM_CHAINS];
  int unsigned num_cells;
  int unsigned cell_chain[];
  int unsigned cell_index[];
  func_e func[];
  int unsigned sources[];
  int unsigned source[];
  int unsigned delay[];
  fault_e fault[];
  int unsigned extra[];

  // scan cells and their history at earlier hub edges
  chain_t cells[NUM_CHAINS];
  chain_t history[HISTORY][NUM_CHAINS];
  longint unsigned edge_count;

  // reset rule and counters
  bit held_reset;
  int unsigned shift_count;
  int unsigned capture_count;
  int unsigned scan_en_changes_clocked;
  int unsigned clk_en_outside_test;
  int unsigned shifts_in_reset;

  logic last_test_mode;
  logic last_wake;
  logic last_scan_en;
  bit four_state;

  bit configured = 0;

  function automatic void configure(sbr_domain_cfg cfg);
    configured = 1;
    if (cfg.num_chains != NUM_CHAINS)
      $fatal(1, "%m: description has %0d chains, model %0d", cfg.num_chains, NUM_CHAINS);
    num_cells = cfg.num_cells;
    cell_chain = new[num_cells];
    cell_index = new[num_cells];
    func = new[num_cells];
    sources = new[num_cells];
    source = new[num_cells * DOMAIN_MAX_SOURCES];
    delay = new[num_cells * DOMAIN_MAX_SOURCES];
    fault = new[num_cells];
    extra = new[num_cells];
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      if (cfg.length[c] > MAX_LENGTH)
        $fatal(1, "%m: chain %0d of %0d cells above MAX_LENGTH", c, cfg.length[c]);
      length[c] = cfg.length[c];
      offset[c] = cfg.offset[c];
      for (int unsigned q = 0; q < length[c]; q++) begin
        cell_chain[offset[c]+q] = c;
        cell_index[offset[c]+q] = q;
      end
    end
    for (int unsigned y = 0; y < num_cells; y++) begin
      func[y] = cfg.func[y];
      sources[y] = cfg.sources[y];
      fault[y] = cfg.fault[y];
      extra[y] = cfg.extra[y];
      for (int unsigned k = 0; k < DOMAIN_MAX_SOURCES; k++) begin
        source[y*DOMAIN_MAX_SOURCES+k] = cfg.source_of(y, k);
        delay[y*DOMAIN_MAX_SOURCES+k]  = cfg.delay(y, k);
      end
    end
  endfunction

  function automatic logic get_cell(int unsigned chain, int unsigned position);
    if (chain >= NUM_CHAINS || position >= length[chain])
      $fatal(1, "%m: cell %0d of chain %0d does not exist", position, chain);
    return cells[chain][position];
  endfunction

  function automatic chain_t get_chain(int unsigned chain);
    chain_t mask = (chain_t'(1) << length[chain]) - 1;
    if (length[chain] == MAX_LENGTH) mask = '1;
    return cells[chain] & mask;
  endfunction

  function automatic void clear_counters();
    shift_count = 0;
    capture_count = 0;
    scan_en_changes_clocked = 0;
    clk_en_outside_test = 0;
    shifts_in_reset = 0;
  endfunction

  // value of cell y as it stood after edge `when`; the edge in progress is edge_count
  function automatic logic value_at(int unsigned y, longint unsigned when);
    int unsigned c = cell_chain[y];
    int unsigned q = cell_index[y];
    if (when + 1 == edge_count) return cells[c][q];
    return history[when%HISTORY][c][q];
  endfunction

  function automatic logic functional(int unsigned y, longint unsigned when);
    logic v[DOMAIN_MAX_SOURCES];
    for (int unsigned k = 0; k < sources[y]; k++)
    v[k] = value_at(source[y*DOMAIN_MAX_SOURCES+k], when - delay[y*DOMAIN_MAX_SOURCES+k]);
    case (func[y])
      FUNC_BUF: return v[0];
      FUNC_INV: return ~v[0];
      FUNC_AND: return (sources[y] == 2) ? (v[0] & v[1]) : (v[0] & v[1] & v[2]);
      FUNC_OR:  return (sources[y] == 2) ? (v[0] | v[1]) : (v[0] | v[1] | v[2]);
      default:  return (sources[y] == 2) ? (v[0] ^ v[1]) : (v[0] ^ v[1] ^ v[2]);
    endcase
  endfunction

  function automatic logic captured(int unsigned y);
    logic value;
    case (fault[y])
      FAULT_SA0: return 1'b0;
      FAULT_SA1: return 1'b1;
      FAULT_X:   return four_state ? 1'bx : 1'($urandom);
      FAULT_STR: begin
        value = functional(y, edge_count);
        for (int unsigned i = 1; i <= extra[y]; i++) value &= functional(y, edge_count - i);
        return value;
      end
      FAULT_STF: begin
        value = functional(y, edge_count);
        for (int unsigned i = 1; i <= extra[y]; i++) value |= functional(y, edge_count - i);
        return value;
      end
      default:   return functional(y, edge_count);
    endcase
  endfunction

  // start from random values, as flops do at power-up; a testbench may configure the model
  // before this block runs
  initial begin
    automatic sbr_domain_cfg cfg = new(NUM_CHAINS);
    automatic logic probe = 1'bx;
    four_state = $isunknown(probe);
    if (!configured) begin
      for (int unsigned c = 0; c < NUM_CHAINS; c++) cfg.set_length(c, MAX_LENGTH);
      cfg.draw_table(1);
      configure(cfg);
    end
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      for (int unsigned q = 0; q < MAX_LENGTH; q++) cells[c][q] = 1'($urandom);
      for (int unsigned h = 0; h < HISTORY; h++) history[h][c] = cells[c];
    end
    edge_count = HISTORY;
    held_reset = 0;
    last_test_mode = 1'b0;
    last_wake = 1'b0;
    last_scan_en = 1'b0;
    clear_counters();
  end

  // latch-based clock gate
  logic enable_latch;
  logic gated_clk;

  always_latch begin
    if (!i_clk) enable_latch = i_clk_en;
  end

  // a continuous assignment, so the gated edge comes in the active region of the hub edge,
  // before the companion's nonblocking updates of scan enable and chain inputs
  assign gated_clk = i_clk & enable_latch;

  // every hub edge: history, reset rule and counters
  always @(posedge i_clk) begin
    for (int unsigned c = 0; c < NUM_CHAINS; c++) history[(edge_count-1)%HISTORY][c] <= cells[c];
    edge_count <= edge_count + 1;

    if (last_test_mode === 1'b1 && i_test_mode === 1'b0) held_reset <= 1'b1;
    else if (last_wake !== 1'b1 && i_wake === 1'b1) held_reset <= 1'b0;
    last_test_mode <= i_test_mode;
    last_wake <= i_wake;
    last_scan_en <= i_scan_en;

    if (i_clk_en === 1'b1) begin
      if (i_scan_en === 1'b1) shift_count <= shift_count + 1;
      else capture_count <= capture_count + 1;
      if (i_scan_en !== last_scan_en) scan_en_changes_clocked <= scan_en_changes_clocked + 1;
      if (i_test_mode !== 1'b1) clk_en_outside_test <= clk_en_outside_test + 1;
      if (i_scan_en === 1'b1 && held_reset) shifts_in_reset <= shifts_in_reset + 1;
    end
  end

  // scan cells; the held reset acts as an asynchronous reset of every cell
  always @(posedge gated_clk or posedge held_reset) begin
    if (held_reset) begin
      for (int unsigned c = 0; c < NUM_CHAINS; c++) cells[c] <= '0;
    end else if (enable_latch === 1'b1) begin
      if (i_scan_en === 1'b1) begin
        for (int unsigned c = 0; c < NUM_CHAINS; c++)
        cells[c] <= (cells[c] << 1) | chain_t'(i_chain_si[c]);
      end else begin
        chain_t next[NUM_CHAINS];
        next = cells;
        for (int unsigned y = 0; y < num_cells; y++)
        next[cell_chain[y]][cell_index[y]] = captured(y);
        cells <= next;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHAINS; c++) o_chain_so[c] = cells[c][length[c]-1];
  end

endmodule
