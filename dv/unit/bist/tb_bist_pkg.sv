package tb_bist_pkg;

  typedef enum int {
    FAULT_STUCK,
    FAULT_TRANSITION,
    FAULT_COUPLING
  } fault_kind_e;

  // stuck: the cell reads and stores value
  // transition: the cell never makes the change to value
  // coupling: a rise of the aggressor cell writes value into the cell
  typedef struct {
    fault_kind_e kind;
    int unsigned addr;
    int unsigned bit_index;
    logic        value;
    int unsigned aggressor_addr;
    int unsigned aggressor_bit;
  } fault_t;

  typedef struct packed {
    logic        we;
    int unsigned addr;
    logic [31:0] data;
  } bus_op_t;

  typedef struct packed {
    int unsigned row;
    int unsigned order;
  } fail_t;

  function automatic string fault_name(fault_kind_e kind);
    case (kind)
      FAULT_STUCK:      return "stuck-at";
      FAULT_TRANSITION: return "transition";
      default:          return "coupling";
    endcase
  endfunction

  class sram_image;
    int unsigned words;
    logic [31:0] data[];
    fault_t faults[$];

    function new(int unsigned words);
      this.words = words;
      data = new[words];
      foreach (data[a]) data[a] = $urandom();
    endfunction

    function sram_image copy();
      sram_image image = new(words);
      image.data   = data;
      image.faults = faults;
      return image;
    endfunction

    function logic [31:0] read(int unsigned addr);
      logic [31:0] value = data[addr];
      foreach (faults[f]) begin
        if (faults[f].kind == FAULT_STUCK && faults[f].addr == addr) begin
          value[faults[f].bit_index] = faults[f].value;
        end
      end
      return value;
    endfunction

    function void write(int unsigned addr, logic [31:0] value);
      logic [31:0] old = data[addr];
      logic [31:0] stored = value;
      foreach (faults[f]) begin
        if (faults[f].addr == addr) begin
          if (faults[f].kind == FAULT_STUCK) begin
            stored[faults[f].bit_index] = faults[f].value;
          end else if (faults[f].kind == FAULT_TRANSITION &&
                       old[faults[f].bit_index] != faults[f].value &&
                       value[faults[f].bit_index] == faults[f].value) begin
            stored[faults[f].bit_index] = old[faults[f].bit_index];
          end
        end
      end
      data[addr] = stored;
      foreach (faults[f]) begin
        if (faults[f].kind == FAULT_COUPLING && faults[f].aggressor_addr == addr &&
            !old[faults[f].aggressor_bit] && stored[faults[f].aggressor_bit]) begin
          data[faults[f].addr][faults[f].bit_index] = faults[f].value;
        end
      end
    endfunction

    function void add_fault(fault_kind_e kind, int unsigned addr, int unsigned bit_index,
                            logic value, int unsigned aggressor_addr = 0,
                            int unsigned aggressor_bit = 0);
      fault_t fault;
      fault.kind = kind;
      fault.addr = addr;
      fault.bit_index = bit_index;
      fault.value = value;
      fault.aggressor_addr = aggressor_addr;
      fault.aggressor_bit = aggressor_bit;
      faults.push_back(fault);
    endfunction
  endclass

  // background word of an address, from the row checkerboard of the specification
  function automatic logic [31:0] background_word(bit checkerboard, int unsigned addr,
                                                  int unsigned col_bits);
    if (!checkerboard) return 32'h0000_0000;
    return ((addr >> col_bits) % 2 == 1) ? 32'haaaa_aaaa : 32'h5555_5555;
  endfunction

endpackage
