package sbr_domain_pkg;

  localparam int unsigned DOMAIN_MAX_CHAINS = 64;
  localparam int unsigned DOMAIN_MAX_LENGTH = 4096;
  localparam int unsigned DOMAIN_MAX_SOURCES = 3;
  localparam int unsigned DOMAIN_MAX_EXTRA = 4;

  typedef enum int unsigned {
    FUNC_BUF,
    FUNC_INV,
    FUNC_AND,
    FUNC_OR,
    FUNC_XOR
  } func_e;

  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_SA0,
    FAULT_SA1,
    FAULT_STR,
    FAULT_STF,
    FAULT_X
  } fault_e;

  // cells are kept in flat arrays, chain by chain, cell 0 of a chain next to its scan input
  class sbr_domain_cfg;
    int unsigned num_chains;
    int unsigned length[DOMAIN_MAX_CHAINS];
    int unsigned offset[DOMAIN_MAX_CHAINS];
    int unsigned num_cells;

    func_e func[];
    int unsigned sources[];
    int unsigned source[];
    fault_e fault[];
    int unsigned extra[];

    bit has_slow_path;
    int unsigned slow_chain;
    int unsigned slow_cell;
    int unsigned slow_source;

    function new(int unsigned num_chains);
      if (num_chains == 0 || num_chains > DOMAIN_MAX_CHAINS)
        $fatal(1, "domain: %0d chains out of range", num_chains);
      this.num_chains = num_chains;
      for (int unsigned c = 0; c < DOMAIN_MAX_CHAINS; c++) length[c] = (c < num_chains) ? 1 : 0;
      layout();
    endfunction

    function int unsigned index(int unsigned chain, int unsigned position);
      if (chain >= num_chains || position >= length[chain])
        $fatal(1, "domain: cell %0d of chain %0d does not exist", position, chain);
      return offset[chain] + position;
    endfunction

    function int unsigned chain_of(int unsigned flat);
      for (int unsigned c = num_chains; c > 0; c--) if (flat >= offset[c-1]) return c - 1;
      return 0;
    endfunction

    // a new layout returns every cell to a buffer of itself
    function void layout();
      num_cells = 0;
      for (int unsigned c = 0; c < DOMAIN_MAX_CHAINS; c++) begin
        offset[c] = num_cells;
        if (c < num_chains) num_cells += length[c];
      end
      func = new[num_cells];
      sources = new[num_cells];
      source = new[num_cells * DOMAIN_MAX_SOURCES];
      fault = new[num_cells];
      extra = new[num_cells];
      for (int unsigned y = 0; y < num_cells; y++) begin
        func[y] = FUNC_BUF;
        sources[y] = 1;
        for (int unsigned k = 0; k < DOMAIN_MAX_SOURCES; k++) source[y*DOMAIN_MAX_SOURCES+k] = y;
        fault[y] = FAULT_NONE;
        extra[y] = 1;
      end
      has_slow_path = 0;
      slow_chain = 0;
      slow_cell = 0;
      slow_source = 0;
    endfunction

    function void set_length(int unsigned chain, int unsigned length);
      if (chain >= num_chains) $fatal(1, "domain: chain %0d does not exist", chain);
      if (length == 0 || length > DOMAIN_MAX_LENGTH)
        $fatal(1, "domain: chain %0d length %0d out of range", chain, length);
      this.length[chain] = length;
      layout();
    endfunction

    function int unsigned get_length(int unsigned chain);
      return length[chain];
    endfunction

    function int unsigned source_of(int unsigned flat, int unsigned k);
      return source[flat*DOMAIN_MAX_SOURCES+k];
    endfunction

    // xorshift, so the table is the same in every simulator
    local int unsigned draw_state;

    local function int unsigned draw(int unsigned range);
      draw_state ^= draw_state << 13;
      draw_state ^= draw_state >> 17;
      draw_state ^= draw_state << 5;
      return draw_state % range;
    endfunction

    function void draw_table(int unsigned seed);
      draw_state = seed ^ 32'h9e37_79b9;
      if (draw_state == 0) draw_state = 1;
      for (int unsigned y = 0; y < num_cells; y++) begin
        func[y] = func_e'(draw(5));
        sources[y] = (func[y] == FUNC_BUF || func[y] == FUNC_INV) ? 1 : 2 + draw(2);
        for (int unsigned k = 0; k < DOMAIN_MAX_SOURCES; k++)
        source[y*DOMAIN_MAX_SOURCES+k] = (k < sources[y]) ? draw(num_cells) : y;
      end
      begin
        int unsigned y = draw(num_cells);
        has_slow_path = 1;
        slow_chain = chain_of(y);
        slow_cell = y - offset[slow_chain];
        slow_source = draw(sources[y]);
      end
    endfunction

    function void set_function(int unsigned chain, int unsigned position, func_e func,
                               int unsigned source_chain[3], int unsigned source_position[3],
                               int unsigned sources);
      int unsigned y = index(chain, position);
      if (sources == 0 || sources > DOMAIN_MAX_SOURCES)
        $fatal(1, "domain: %0d sources out of range", sources);
      this.func[y] = func;
      this.sources[y] = sources;
      for (int unsigned k = 0; k < DOMAIN_MAX_SOURCES; k++)
      source[y*DOMAIN_MAX_SOURCES+k] = (k < sources) ? index(source_chain[k], source_position[k]) :
          y;
    endfunction

    function void set_slow_path(int unsigned chain, int unsigned position, int unsigned source);
      int unsigned y = index(chain, position);
      if (source >= sources[y]) $fatal(1, "domain: cell has no source %0d", source);
      has_slow_path = 1;
      slow_chain = chain;
      slow_cell = position;
      slow_source = source;
    endfunction

    function void clear_slow_path();
      has_slow_path = 0;
    endfunction

    function void set_fault(int unsigned chain, int unsigned position, fault_e kind,
                            int unsigned extra = 1);
      int unsigned y = index(chain, position);
      if (extra == 0 || extra > DOMAIN_MAX_EXTRA) $fatal(1, "domain: extra delay %0d", extra);
      fault[y] = kind;
      this.extra[y] = extra;
    endfunction

    function void clear_faults();
      for (int unsigned y = 0; y < num_cells; y++) begin
        fault[y] = FAULT_NONE;
        extra[y] = 1;
      end
    endfunction

    // path delay in edges from source k of cell y
    function int unsigned delay(int unsigned y, int unsigned k);
      return (has_slow_path && y == offset[slow_chain] + slow_cell && k == slow_source) ? 2 : 1;
    endfunction

    function string describe();
      string text = "";
      if (has_slow_path)
        text = {
          text,
          $sformatf(
              "two-cycle path: source %0d of chain %0d cell %0d\n",
              slow_source,
              slow_chain,
              slow_cell
          )
        };
      for (int unsigned y = 0; y < num_cells; y++)
      if (fault[y] != FAULT_NONE)
        text = {
          text,
          $sformatf(
              "%s on chain %0d cell %0d\n", fault[y].name(), chain_of(y), y - offset[chain_of(y)]
          )
        };
      return text;
    endfunction
  endclass

endpackage
