package slice_pkg;
  import tmb_pkg::*;

  typedef logic [MAX_PHYS_BITS-1:0] phys_word_t;
  typedef logic [MAX_DATA_BITS-1:0] data_word_t;

  // RANDOM SOURCE
  class slice_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Inclusive range
    function int range(int low, int high);
      longint unsigned span;
      span = longint'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function phys_word_t word(int bits);
      phys_word_t value;
      longint unsigned bits64;
      for (int i = 0; i < MAX_PHYS_BITS; i++) begin
        bits64   = next();
        value[i] = (i < bits) ? bits64[40] : 1'b0;
      end
      return value;
    endfunction
  endclass

  // STUCK CELLS, shared by the RAM models and the reference
  class fault_set;
    phys_word_t force_one[int];
    phys_word_t force_zero[int];

    function void clear();
      force_one.delete();
      force_zero.delete();
    endfunction

    function void add(int row, int column, bit value);
      phys_word_t mask;
      mask = phys_word_t'(1) << column;
      if (!force_one.exists(row)) begin
        force_one[row]  = '0;
        force_zero[row] = '0;
      end
      if (value) begin
        force_one[row]  = force_one[row] | mask;
        force_zero[row] = force_zero[row] & ~mask;
      end else begin
        force_zero[row] = force_zero[row] | mask;
        force_one[row]  = force_one[row] & ~mask;
      end
    endfunction

    function phys_word_t apply(int row, phys_word_t data);
      if (force_one.exists(row)) data = (data | force_one[row]) & ~force_zero[row];
      return data;
    endfunction

    function int size();
      return force_one.num();
    endfunction
  endclass

  fault_set fault_registry[string];

  function automatic fault_set fault_lookup(string path);
    if (!fault_registry.exists(path)) fault_registry[path] = new();
    return fault_registry[path];
  endfunction

  // ECC CODE
  // Column syndromes of a code word, typed from the specification's table: data bits 0 to 63,
  // then check bits 0 to 7.
  localparam logic [ECC_CHECK_BITS-1:0] CODE_TABLE[ECC_CODE_BITS] = '{
      8'b00000111,
      8'b00001011,
      8'b00001101,
      8'b00001110,
      8'b00010011,
      8'b00010101,
      8'b00010110,
      8'b00011001,
      8'b00011010,
      8'b00011100,
      8'b00100011,
      8'b00100101,
      8'b00100110,
      8'b00101001,
      8'b00101010,
      8'b00101100,
      8'b00110001,
      8'b00110010,
      8'b00110100,
      8'b00111000,
      8'b01000011,
      8'b01000101,
      8'b01000110,
      8'b01001001,
      8'b01001010,
      8'b01001100,
      8'b01010001,
      8'b01010010,
      8'b01010100,
      8'b01011000,
      8'b01100001,
      8'b01100010,
      8'b01100100,
      8'b01101000,
      8'b01110000,
      8'b10000011,
      8'b10000101,
      8'b10000110,
      8'b10001001,
      8'b10001010,
      8'b10001100,
      8'b10010001,
      8'b10010010,
      8'b10010100,
      8'b10011000,
      8'b10100001,
      8'b10100010,
      8'b10100100,
      8'b10101000,
      8'b10110000,
      8'b11000001,
      8'b11000010,
      8'b11000100,
      8'b11001000,
      8'b11010000,
      8'b11100000,
      8'b00011111,
      8'b00111110,
      8'b01111100,
      8'b11111000,
      8'b11110001,
      8'b11100011,
      8'b11000111,
      8'b10001111,
      8'b00000001,
      8'b00000010,
      8'b00000100,
      8'b00001000,
      8'b00010000,
      8'b00100000,
      8'b01000000,
      8'b10000000
  };

  typedef ecc_code_status_t [MAX_CODE_WORDS-1:0] code_status_t;

  // Stored columns of the code words of a data word. Check bit j of a code word is the XOR of the
  // data bits whose column syndrome has bit j set.
  function automatic phys_word_t ecc_encode(data_word_t data, int code_words);
    phys_word_t stored;
    logic [ECC_CHECK_BITS-1:0] check;
    stored = '0;
    for (int k = 0; k < code_words; k++) begin
      check = '0;
      for (int i = 0; i < ECC_DATA_BITS; i++) begin
        stored[k*ECC_CODE_BITS+i] = data[k*ECC_DATA_BITS+i];
        if (data[k*ECC_DATA_BITS+i]) check = check ^ CODE_TABLE[i];
      end
      for (int j = 0; j < ECC_CHECK_BITS; j++) stored[k*ECC_CODE_BITS+ECC_DATA_BITS+j] = check[j];
    end
    return stored;
  endfunction

  // Syndrome, result and corrected data of each code word of a stored word
  function automatic void ecc_decode(phys_word_t stored, int code_words, output data_word_t data,
                                     output code_status_t status);
    logic [ECC_CHECK_BITS-1:0] syndrome;
    int column;
    data   = '0;
    status = '0;
    for (int k = 0; k < code_words; k++) begin
      syndrome = '0;
      for (int c = 0; c < ECC_CODE_BITS; c++) begin
        if (stored[k*ECC_CODE_BITS+c]) syndrome = syndrome ^ CODE_TABLE[c];
      end
      column = -1;
      for (int c = 0; c < ECC_CODE_BITS; c++) if (CODE_TABLE[c] == syndrome) column = c;
      for (int i = 0; i < ECC_DATA_BITS; i++) data[k*ECC_DATA_BITS+i] = stored[k*ECC_CODE_BITS+i];
      status[k].syndrome = syndrome;
      if (syndrome == '0) begin
        status[k].result = ECC_NONE;
      end else if (column >= 0) begin
        status[k].result = ECC_CORRECTED;
        if (column < ECC_DATA_BITS) data[k*ECC_DATA_BITS+column] = !data[k*ECC_DATA_BITS+column];
      end else begin
        status[k].result = ECC_UNCORRECTABLE;
      end
    end
  endfunction

  function automatic bit any_result(code_status_t status, ecc_result_e result);
    for (int k = 0; k < MAX_CODE_WORDS; k++) if (status[k].result == result) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_syndrome(code_status_t status);
    for (int k = 0; k < MAX_CODE_WORDS; k++) if (status[k].syndrome != '0) return 1'b1;
    return 1'b0;
  endfunction

  // Stored columns that an injection setting inverts
  function automatic phys_word_t inject_mask(ecc_inject_t inject);
    phys_word_t mask;
    mask = '0;
    if (inject.valid0) mask[inject.column0] = 1'b1;
    if (inject.valid1) mask[inject.column1] = 1'b1;
    return mask;
  endfunction

  // REFERENCE TYPES
  typedef struct {
    bit pause;
    int pause_length;
    int element;
    int op;
    int row;
    int kind;
    bit polarity;
    bit last;
  } entry_t;

  typedef struct {
    int           element;
    int           op;
    int           row;
    bit           spare_hit;
    bit           last;
    bit           main_fail;
    phys_word_t   main_syndrome;
    bit           spare_valid;
    bit           spare_fail;
    phys_word_t   spare_syndrome;
    data_word_t   read_data;
    bit           ecc_view;
    code_status_t ecc_code;
  } result_t;

  // ELEMENT WORDS
  function automatic march_element_t march_element(addr_order_e order, int count, int kinds[8],
                                                   bit polarities[8]);
    march_element_t element;
    element = '0;
    element.order = order;
    element.last_op = 3'(count - 1);
    for (int i = 0; i < count; i++) begin
      element.ops[i].kind = op_kind_e'(kinds[i]);
      element.ops[i].polarity = polarities[i];
    end
    return element;
  endfunction

  function automatic march_element_t pause_element(int length);
    march_element_t element;
    element = '0;
    element.pause = 1'b1;
    element[PAUSE_BITS-1:0] = PAUSE_BITS'(length);
    return element;
  endfunction

  // REFERENCE MODEL
  // Written from the rules of the specification: orders, backgrounds, views, CAM and steering.
  class slice_reference;
    int          depth;
    int          width;
    int          addr_bits;
    bit          two_port;
    phys_word_t  main_memory     [];
    phys_word_t  spare_memory    [2 ];
    fault_set    main_faults;
    fault_set    spare_faults;
    repair_t     repair;
    entry_t      entries         [$ ];
    result_t     results         [$ ];
    int          op_count;

    // ECC arrays: the code, the injection setting for test writes and the events of a run
    bit          ecc;
    int          code_words;
    int          data_bits;
    ecc_inject_t test_inject;
    int          injected_writes;
    ecc_event_t  events          [$ ];

    function new(int depth, int width, int addr_bits, bit two_port, bit ecc, fault_set main_faults,
                 fault_set spare_faults);
      this.depth = depth;
      this.width = width;
      this.addr_bits = addr_bits;
      this.two_port = two_port;
      this.ecc = ecc;
      this.code_words = ecc ? width / ECC_CODE_BITS : 0;
      this.data_bits = ecc ? code_words * ECC_DATA_BITS : width;
      this.test_inject = '0;
      this.main_faults = main_faults;
      this.spare_faults = spare_faults;
      main_memory = new[depth];
      foreach (main_memory[i]) main_memory[i] = '0;
      spare_memory[0] = '0;
      spare_memory[1] = '0;
      repair = '0;
    endfunction

    // Address of step i under an order
    function int order_row(addr_order_e order, int step, int stride);
      int group;
      unique case (order)
        ORDER_UP: return step;
        ORDER_DOWN: return depth - 1 - step;
        ORDER_COMPLEMENT: return (step % 2 == 0) ? step / 2 : depth - 1 - (step - 1) / 2;
        default: begin
          // 0, 2^k, 2 x 2^k, ..., then 1, 1 + 2^k, ...
          group = depth >> stride;
          return (step % group) * (1 << stride) + step / group;
        end
      endcase
    endfunction

    function bit background_bit(background_e background, word_t word, int row, int column);
      unique case (background)
        BG_SOLID: return 1'b0;
        BG_CHECKERBOARD: return ((row ^ column) & 1) != 0;
        BG_ROW_STRIPE: return (row & 1) != 0;
        BG_COLUMN_STRIPE: return (column & 1) != 0;
        BG_WORD: return word[column%32];
        default: return 1'b0;
      endcase
    endfunction

    function phys_word_t pattern(background_e background, word_t word, int row, int columns,
                                 bit polarity);
      phys_word_t value;
      value = '0;
      for (int b = 0; b < columns; b++)
      value[b] = background_bit(background, word, row, b) ^ polarity;
      return value;
    endfunction

    // Entries of an algorithm in issue order
    function void build(march_element_t elements[$], int stride);
      entry_t entry;
      int last_index;
      entries.delete();
      op_count = 0;
      foreach (elements[e]) begin
        if (elements[e].pause) begin
          entry = '{default: 0};
          entry.pause = 1'b1;
          entry.element = e;
          entry.pause_length = int'(elements[e][PAUSE_BITS-1:0]);
          entries.push_back(entry);
        end else begin
          for (int s = 0; s < depth; s++) begin
            for (int o = 0; o <= int'(elements[e].last_op); o++) begin
              entry = '{default: 0};
              entry.element = e;
              entry.op = o;
              entry.row = order_row(elements[e].order, s, stride);
              entry.kind = int'(elements[e].ops[o].kind);
              entry.polarity = elements[e].ops[o].polarity;
              entries.push_back(entry);
              op_count++;
            end
          end
        end
      end
      last_index = -1;
      foreach (entries[i]) if (!entries[i].pause) last_index = i;
      if (last_index >= 0) entries[last_index].last = 1'b1;
    endfunction

    // Repaired view: spare row 0 wins over spare row 1
    function int spare_of(int row);
      if (repair.row0.valid && int'(repair.row0.row) == row) return 0;
      if (repair.row1.valid && int'(repair.row1.row) == row) return 1;
      return -1;
    endfunction

    function phys_word_t to_physical(data_word_t logical);
      phys_word_t value;
      value = '0;
      for (int b = 0; b < width; b++) value[b] = logical[b];
      if (repair.col0.valid) value[width] = logical[repair.col0.col];
      if (repair.col1.valid) value[width+1] = logical[repair.col1.col];
      return value;
    endfunction

    function data_word_t to_logical(phys_word_t physical);
      data_word_t value;
      value = '0;
      for (int b = 0; b < width; b++) begin
        if (repair.col0.valid && int'(repair.col0.col) == b) value[b] = physical[width];
        else if (repair.col1.valid && int'(repair.col1.col) == b) value[b] = physical[width+1];
        else value[b] = physical[b];
      end
      return value;
    endfunction

    // A repaired row is written in its spare row and in the main row
    function void logical_write(int row, data_word_t data);
      int spare;
      spare = spare_of(row);
      if (spare >= 0) spare_memory[spare] = to_physical(data);
      main_memory[row] = to_physical(data);
    endfunction

    function data_word_t logical_read(int row, output bit from_spare);
      int spare;
      spare = spare_of(row);
      from_spare = spare >= 0;
      if (from_spare) return to_logical(spare_faults.apply(spare, spare_memory[spare]));
      return to_logical(main_faults.apply(row, main_memory[row]));
    endfunction

    // Compare stream of an uninterrupted run. The ECC view writes the code words of the data
    // background and compares the corrected data bits.
    function void run(bit raw_view, bit ecc_view, background_e background, word_t word);
      result_t result;
      phys_word_t expected;
      phys_word_t actual;
      phys_word_t written;
      data_word_t logical;
      data_word_t corrected;
      code_status_t status;
      bit from_spare;
      bit is_read;
      bit is_write;
      bit expect_polarity;
      results.delete();
      events.delete();
      injected_writes = 0;
      foreach (entries[i]) begin
        if (entries[i].pause) continue;
        is_read = entries[i].kind != int'(OP_KIND_WRITE);
        is_write = entries[i].kind == int'(OP_KIND_WRITE) ||
            (two_port && entries[i].kind == int'(OP_KIND_RDW));
        expect_polarity = (entries[i].kind == int'(OP_KIND_RDW)) ? !entries[i].polarity :
            entries[i].polarity;
        if (is_read) begin
          result = '{default: 0};
          result.element = entries[i].element;
          result.op = entries[i].op;
          result.row = entries[i].row;
          result.last = entries[i].last;
          if (raw_view) begin
            expected = pattern(background, word, entries[i].row, width + 2, expect_polarity);
            actual = main_faults.apply(entries[i].row, main_memory[entries[i].row]);
            result.main_syndrome = actual ^ expected;
            result.read_data = data_word_t'(actual) & ((data_word_t'(1) << width) - 1);
            if (entries[i].row < 2) begin
              result.spare_valid = 1'b1;
              actual = spare_faults.apply(entries[i].row, spare_memory[entries[i].row]);
              result.spare_syndrome = actual ^ expected;
            end
          end else if (ecc_view) begin
            expected = pattern(background, word, entries[i].row, data_bits, expect_polarity);
            logical  = logical_read(entries[i].row, from_spare);
            ecc_decode(phys_word_t'(logical), code_words, corrected, status);
            result.spare_hit = from_spare;
            result.read_data = corrected;
            result.main_syndrome = phys_word_t'(corrected) ^ expected;
            result.ecc_view = 1'b1;
            result.ecc_code = status;
            if (any_syndrome(status)) begin
              events.push_back('{row: ROW_BITS'(entries[i].row), source: ECC_SOURCE_TEST,
                               spare: from_spare, code: status});
            end
          end else begin
            expected = pattern(background, word, entries[i].row, width, expect_polarity);
            logical = logical_read(entries[i].row, from_spare);
            result.spare_hit = from_spare;
            result.read_data = logical;
            result.main_syndrome = phys_word_t'(logical) ^ expected;
          end
          // An uncorrectable code word fails an ECC-view read even when its data bits match
          result.main_fail = |result.main_syndrome ||
              (result.ecc_view && any_result(result.ecc_code, ECC_UNCORRECTABLE));
          result.spare_fail = |result.spare_syndrome;
          results.push_back(result);
        end
        if (is_write) begin
          if (raw_view) begin
            written = pattern(background, word, entries[i].row, width + 2, entries[i].polarity);
            main_memory[entries[i].row] = written;
            if (entries[i].row < 2) spare_memory[entries[i].row] = written;
          end else if (ecc_view) begin
            written = ecc_encode(
                data_word_t'(pattern(
                    background, word, entries[i].row, data_bits, entries[i].polarity
                )),
                code_words
            );
            if (test_inject.mode != INJECT_OFF && test_inject.test) begin
              written = written ^ inject_mask(test_inject);
              injected_writes++;
              if (test_inject.mode == INJECT_ONCE) test_inject.mode = INJECT_OFF;
            end
            logical_write(entries[i].row, data_word_t'(written));
          end else begin
            logical_write(entries[i].row, data_word_t'(pattern(
                          background, word, entries[i].row, width, entries[i].polarity)));
          end
        end
      end
    endfunction
  endclass

endpackage
