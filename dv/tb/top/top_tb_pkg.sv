// Top-level testbench package

`include "rds_defs.vh"

package top_tb_pkg;

  // Reference model, memory and record level
  import "DPI-C" function void rds_dpi_mem_clear();
  import "DPI-C" function void rds_dpi_mem_write(
    input longint addr,
    input int value
  );
  import "DPI-C" function void rds_dpi_mem_read_error(
    input longint addr,
    input longint length
  );
  import "DPI-C" function void rds_dpi_mem_write_error(
    input longint addr,
    input longint length
  );
  import "DPI-C" function void rds_dpi_mem_clear_errors();
  import "DPI-C" function void rds_dpi_set_sub(
    input int set,
    input int query_symbol,
    input int target_symbol,
    input int value
  );
  import "DPI-C" function void rds_dpi_set_gaps(
    input int set,
    input int q1,
    input int e1,
    input int q2,
    input int e2
  );
  import "DPI-C" function void rds_dpi_set_published(
    input int set,
    input int valid
  );
  import "DPI-C" function void rds_dpi_set_tb_depth(input int depth);
  import "DPI-C" function int rds_dpi_run_desc_at(
    input longint addr,
    input int queue_number,
    input int index,
    input int seq,
    input int group_width
  );
  import "DPI-C" function int rds_dpi_cpl_word(input int index);
  import "DPI-C" function string rds_dpi_run_error();
  import "DPI-C" function int rds_dpi_rec_count();
  import "DPI-C" function longint rds_dpi_rec_addr();
  import "DPI-C" function int rds_dpi_rec_word(input int index);
  import "DPI-C" function int rds_dpi_rec_undefined();

  localparam int QUEUES = `RDS_NUM_QUEUES;
  localparam int ARRAYS = `RDS_NUM_ARRAYS;
  localparam int SETS = `RDS_NUM_SETS;
  localparam int ALPHA = `RDS_ALPHA;
  localparam int PES = `RDS_ARRAY_PES;
  localparam int BEAT_BYTES = `RDS_AXI_DATA_W / 8;

  // Memory layout
  localparam longint unsigned DESC_RING_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned CPL_RING_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned RING_STRIDE = 64'h0000_0000_0010_0000;
  localparam longint unsigned SEQUENCE_BASE = 64'h0000_0003_0000_0000;
  localparam longint unsigned RESULT_BASE = 64'h0000_0004_0000_0000;

  // Fill of memory that the block must not change
  localparam byte unsigned GUARD_BYTE = 8'hA5;

  // Completion record fields
  typedef enum int {
    CPL_CAUSE,
    CPL_TRAPPED,
    CPL_ZDROP,
    CPL_LAST_OK,
    CPL_MQE_OK,
    CPL_MTE_OK,
    CPL_BONUS,
    CPL_TB,
    CPL_FILTERED,
    CPL_SCREENED,
    CPL_INCOMPLETE,
    CPL_TAG,
    CPL_LAST_D,
    CPL_INDEX,
    CPL_SEQ,
    CPL_QUEUE,
    CPL_SCORE,
    CPL_END_I,
    CPL_END_J,
    CPL_GMAX,
    CPL_GMAX_I,
    CPL_GMAX_J,
    CPL_MQE,
    CPL_MQE_J,
    CPL_MTE_I,
    CPL_MTE,
    CPL_OP_COUNT,
    CPL_FIRST,
    CPL_CELLS,
    CPL_START_I,
    CPL_START_J,
    CPL_BOUND,
    CPL_RESERVED,
    CPL_FIELDS
  } cpl_field_t;

  function automatic string cpl_field_name(int field);
    case (field)
      CPL_CAUSE: return "CAUSE";
      CPL_TRAPPED: return "TRAPPED";
      CPL_ZDROP: return "ZDROP";
      CPL_LAST_OK: return "LAST_OK";
      CPL_MQE_OK: return "MQE_OK";
      CPL_MTE_OK: return "MTE_OK";
      CPL_BONUS: return "BONUS";
      CPL_TB: return "TB";
      CPL_FILTERED: return "FILTERED";
      CPL_SCREENED: return "SCREENED";
      CPL_INCOMPLETE: return "INCOMPLETE";
      CPL_TAG: return "TAG";
      CPL_LAST_D: return "LAST_D";
      CPL_INDEX: return "INDEX";
      CPL_SEQ: return "SEQ";
      CPL_QUEUE: return "QUEUE";
      CPL_SCORE: return "SCORE";
      CPL_END_I: return "END_I";
      CPL_END_J: return "END_J";
      CPL_GMAX: return "GMAX";
      CPL_GMAX_I: return "GMAX_I";
      CPL_GMAX_J: return "GMAX_J";
      CPL_MQE: return "MQE";
      CPL_MQE_J: return "MQE_J";
      CPL_MTE_I: return "MTE_I";
      CPL_MTE: return "MTE";
      CPL_OP_COUNT: return "OP_COUNT";
      CPL_FIRST: return "FIRST";
      CPL_CELLS: return "CELLS";
      CPL_START_I: return "START_I";
      CPL_START_J: return "START_J";
      CPL_BOUND: return "BOUND";
      default: return "RESERVED";
    endcase
  endfunction

  // Reserved bits are folded into one value, so that any set bit shows
  class cpl_record;
    logic [`RDS_CPL_W-1:0] record;

    function new(logic [`RDS_CPL_W-1:0] bits);
      record = bits;
    endfunction

    function longint field(int which);
      case (which)
        CPL_CAUSE: return longint'(record[`RDS_CPL_CAUSE]);
        CPL_TRAPPED: return longint'(record[`RDS_CPL_TRAPPED]);
        CPL_ZDROP: return longint'(record[`RDS_CPL_ZDROP]);
        CPL_LAST_OK: return longint'(record[`RDS_CPL_LAST_OK]);
        CPL_MQE_OK: return longint'(record[`RDS_CPL_MQE_OK]);
        CPL_MTE_OK: return longint'(record[`RDS_CPL_MTE_OK]);
        CPL_BONUS: return longint'(record[`RDS_CPL_BONUS]);
        CPL_TB: return longint'(record[`RDS_CPL_TB]);
        CPL_FILTERED: return longint'(record[`RDS_CPL_FILTERED]);
        CPL_SCREENED: return longint'(record[`RDS_CPL_SCREENED]);
        CPL_INCOMPLETE: return longint'(record[`RDS_CPL_INCOMPLETE]);
        CPL_TAG: return longint'(record[`RDS_CPL_TAG]);
        CPL_LAST_D: return longint'(record[`RDS_CPL_LAST_D]);
        CPL_INDEX: return longint'(record[`RDS_CPL_INDEX]);
        CPL_SEQ: return longint'(record[`RDS_CPL_SEQ]);
        CPL_QUEUE: return longint'(record[`RDS_CPL_QUEUE]);
        CPL_SCORE: return longint'($signed(record[`RDS_CPL_SCORE]));
        CPL_END_I: return longint'(record[`RDS_CPL_END_I]);
        CPL_END_J: return longint'(record[`RDS_CPL_END_J]);
        CPL_GMAX: return longint'($signed(record[`RDS_CPL_GMAX]));
        CPL_GMAX_I: return longint'(record[`RDS_CPL_GMAX_I]);
        CPL_GMAX_J: return longint'(record[`RDS_CPL_GMAX_J]);
        CPL_MQE: return longint'($signed(record[`RDS_CPL_MQE]));
        CPL_MQE_J: return longint'(record[`RDS_CPL_MQE_J]);
        CPL_MTE_I: return longint'(record[`RDS_CPL_MTE_I]);
        CPL_MTE: return longint'($signed(record[`RDS_CPL_MTE]));
        CPL_OP_COUNT: return longint'(record[`RDS_CPL_OP_COUNT]);
        CPL_FIRST: return longint'(record[`RDS_CPL_FIRST]);
        CPL_CELLS: return longint'(record[`RDS_CPL_CELLS]);
        CPL_START_I: return longint'(record[`RDS_CPL_START_I]);
        CPL_START_J: return longint'(record[`RDS_CPL_START_J]);
        CPL_BOUND: return longint'(record[`RDS_CPL_BOUND]);
        default:
        return longint'({record[15:14], record[95:84]}) | longint'(|record[511:480]) << 14;
      endcase
    endfunction
  endclass

  function automatic longint cpl_field(logic [`RDS_CPL_W-1:0] record, int field);
    cpl_record holder = new(record);
    return holder.field(field);
  endfunction

  // Seeded generator (xorshift64*), so runs repeat in both simulators
  class rng_t;
    longint unsigned state;

    function new(longint unsigned seed);
      state = (seed == 0) ? 64'h2545f4914f6cdd1d : seed;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545f4914f6cdd1d;
    endfunction

    function int below(int count);
      if (count <= 1) return 0;
      return int'((next() >> 16) % longint'(count));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // Seed of a readable name (FNV-1a)
  function automatic longint unsigned seed_of(string name);
    longint unsigned hash = 64'hcbf29ce484222325;
    for (int k = 0; k < name.len(); k++) hash = (hash ^ longint'(name[k])) * 64'h100000001b3;
    return hash;
  endfunction

  // Sparse memory shared by the memory model and the software layer
  class memory_state;
    logic [127:0] beats[longint unsigned];
    bit readable[longint unsigned];
    bit writable[longint unsigned];
    longint unsigned read_error_base[$];
    longint unsigned read_error_end[$];
    longint unsigned write_error_base[$];
    longint unsigned write_error_end[$];
    longint unsigned hold_base[$];
    longint unsigned hold_end[$];
    longint unsigned hold_write_base[$];
    longint unsigned hold_write_end[$];
    longint write_done[longint unsigned];
    longint read_done[longint unsigned];
    longint write_issued[longint unsigned];
    longint read_issued[longint unsigned];
    int held_reads;
    bit release_holds;
    bit check_regions = 1'b1;
    bit mirror = 1'b1;
    longint cycle;

    function void clear();
      beats.delete();
      readable.delete();
      writable.delete();
      write_done.delete();
      read_done.delete();
      write_issued.delete();
      read_issued.delete();
      clear_errors();
      hold_base.delete();
      hold_end.delete();
      hold_write_base.delete();
      hold_write_end.delete();
      rds_dpi_mem_clear();
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      longint unsigned key = addr >> 4;
      logic [127:0] beat = beats.exists(key) ? beats[key] : '0;
      beat[8*addr[3:0]+:8] = value;
      beats[key] = beat;
      if (mirror) rds_dpi_mem_write(longint'(addr), int'(value));
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      longint unsigned key = addr >> 4;
      logic [127:0] beat;
      if (!beats.exists(key)) return 8'h00;
      beat = beats[key];
      return beat[8*addr[3:0]+:8];
    endfunction

    function void write_word(longint unsigned addr, int unsigned value);
      for (int k = 0; k < 4; k++) write_byte(addr + k, byte'(value >> (8 * k)));
    endfunction

    function int unsigned read_word(longint unsigned addr);
      int unsigned value = 0;
      for (int k = 3; k >= 0; k--) value = (value << 8) | read_byte(addr + k);
      return value;
    endfunction

    function void fill(longint unsigned addr, longint unsigned length, byte unsigned value);
      for (longint unsigned k = 0; k < length; k++) write_byte(addr + k, value);
    endfunction

    function logic [127:0] read_beat(longint unsigned addr);
      return beats.exists(addr >> 4) ? beats[addr>>4] : '0;
    endfunction

    // Apply a write of the block, which the model never sees
    function void write_beat(longint unsigned addr, logic [127:0] data, logic [15:0] strobe);
      logic [127:0] beat = read_beat(addr);
      for (int k = 0; k < 16; k++) if (strobe[k]) beat[8*k+:8] = data[8*k+:8];
      beats[addr>>4] = beat;
    endfunction

    function void mark_readable(longint unsigned addr, longint unsigned length);
      if (length == 0) return;
      for (longint unsigned key = addr >> 4; key <= (addr + length - 1) >> 4; key++)
        readable[key] = 1'b1;
    endfunction

    function void mark_writable(longint unsigned addr, longint unsigned length);
      if (length == 0) return;
      for (longint unsigned key = addr >> 4; key <= (addr + length - 1) >> 4; key++)
        writable[key] = 1'b1;
    endfunction

    // Error ranges cover whole beats, and the model gets the same beats
    function void add_read_error(longint unsigned addr, longint unsigned length);
      longint unsigned base = addr & ~64'hF;
      longint unsigned last = ((addr + length + 15) & ~64'hF);
      read_error_base.push_back(base);
      read_error_end.push_back(last);
      rds_dpi_mem_read_error(longint'(base), longint'(last - base));
    endfunction

    function void add_write_error(longint unsigned addr, longint unsigned length);
      longint unsigned base = addr & ~64'hF;
      longint unsigned last = ((addr + length + 15) & ~64'hF);
      write_error_base.push_back(base);
      write_error_end.push_back(last);
      rds_dpi_mem_write_error(longint'(base), longint'(last - base));
    endfunction

    function void clear_errors();
      read_error_base.delete();
      read_error_end.delete();
      write_error_base.delete();
      write_error_end.delete();
      rds_dpi_mem_clear_errors();
    endfunction

    function bit read_fails(longint unsigned addr);
      foreach (read_error_base[k])
      if (addr + 16 > read_error_base[k] && addr < read_error_end[k]) return 1'b1;
      return 1'b0;
    endfunction

    function bit write_fails(longint unsigned addr, int beats_in_burst);
      longint unsigned last = addr + 16 * beats_in_burst;
      foreach (write_error_base[k])
      if (last > write_error_base[k] && addr < write_error_end[k]) return 1'b1;
      return 1'b0;
    endfunction

    // Hold back the return of every read burst that touches the range
    function void hold_reads(longint unsigned addr, longint unsigned length);
      hold_base.push_back(addr);
      hold_end.push_back(addr + length);
      release_holds = 1'b0;
    endfunction

    function void release_held_reads();
      hold_base.delete();
      hold_end.delete();
      release_holds = 1'b1;
    endfunction

    function bit held(longint unsigned addr, int beats_in_burst);
      longint unsigned last = addr + 16 * beats_in_burst;
      foreach (hold_base[k]) if (last > hold_base[k] && addr < hold_end[k]) return 1'b1;
      return 1'b0;
    endfunction

    // Hold back the write response of every burst that touches the range
    function void hold_write_responses(longint unsigned addr, longint unsigned length);
      hold_write_base.push_back(addr);
      hold_write_end.push_back(addr + length);
    endfunction

    function void release_write_responses();
      hold_write_base.delete();
      hold_write_end.delete();
    endfunction

    function bit write_held(longint unsigned addr, int beats_in_burst);
      longint unsigned last = addr + 16 * beats_in_burst;
      foreach (hold_write_base[k])
      if (last > hold_write_base[k] && addr < hold_write_end[k]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  memory_state memory = new();

  // Parameter set contents as software holds them
  class param_set;
    int sub[ALPHA][ALPHA];
    int q1;
    int e1;
    int q2;
    int e2;

    function void simple(int match, int mismatch, int open1, int extend1, int open2,
                         int extend2);
      for (int a = 0; a < ALPHA; a++)
      for (int b = 0; b < ALPHA; b++) sub[a][b] = (a == b) ? match : mismatch;
      q1 = open1;
      e1 = extend1;
      q2 = open2;
      e2 = extend2;
    endfunction

    function void copy_from(param_set other);
      for (int a = 0; a < ALPHA; a++) for (int b = 0; b < ALPHA; b++) sub[a][b] = other.sub[a][b];
      q1 = other.q1;
      e1 = other.e1;
      q2 = other.q2;
      e2 = other.e2;
    endfunction

    function void random_fill(rng_t rng);
      for (int a = 0; a < ALPHA; a++)
      for (int b = 0; b < ALPHA; b++)
      sub[a][b] = (a == b) ? rng.range(1, 12) : (rng.chance(5) ? rng.range(-64, 63) :
                                                 rng.range(-6, 3));
      q1 = rng.range(0, 20);
      e1 = rng.range(1, 6);
      q2 = rng.range(10, 63);
      e2 = rng.range(0, 3);
    endfunction

    function void mirror_to_model(int set);
      for (int a = 0; a < ALPHA; a++)
      for (int b = 0; b < ALPHA; b++) rds_dpi_set_sub(set, a, b, sub[a][b]);
      rds_dpi_set_gaps(set, q1, e1, q2, e2);
      rds_dpi_set_published(set, 1);
    endfunction
  endclass

  function automatic string mode_name(int mode);
    case (mode)
      0: return "global";
      1: return "extension";
      2: return "local";
      default: return "mode?";
    endcase
  endfunction

  function automatic string alphabet_name(int alphabet);
    string name = alphabet ? "protein" : "dna";
    return name;
  endfunction

  // One job, its descriptor and what the model expects of it
  class job_item;
    string name;
    int queue;
    int index;
    int seq;
    int tag;
    int mode;
    int alphabet;
    int band;
    int traceback;
    int zdrop_en;
    int zdrop;
    int bonus;
    int set;
    longint unsigned query_base;
    longint unsigned target_base;
    int query_window;
    int target_window;
    int query_start;
    int target_start;
    int m;
    int n;
    longint unsigned result_base;
    int result_size;
    int screen;
    int limit;

    logic [`RDS_DESC_W-1:0] desc;
    logic [`RDS_CPL_W-1:0] expect_record;
    int expect_ops[];
    longint unsigned expect_ops_addr;
    bit ops_undefined;
    bit expect_parked;
    bit expect_ready;
    longint doorbell_cycle;
    longint done_cycle;

    function logic [`RDS_DESC_W-1:0] pack();
      logic [`RDS_DESC_W-1:0] bits = '0;
      bits[`RDS_DESC_MODE] = mode[1:0];
      bits[`RDS_DESC_TB] = traceback[0];
      bits[`RDS_DESC_ALPHA] = alphabet[0];
      bits[`RDS_DESC_BAND] = band[1:0];
      bits[`RDS_DESC_ZDROP_EN] = zdrop_en[0];
      bits[`RDS_DESC_SCREEN] = screen[0];
      bits[`RDS_DESC_SET] = set[2:0];
      bits[`RDS_DESC_TAG] = tag[15:0];
      bits[`RDS_DESC_ZDROP] = zdrop[15:0];
      bits[`RDS_DESC_BONUS] = bonus[15:0];
      bits[`RDS_DESC_QUERY_BASE] = query_base;
      bits[`RDS_DESC_TARGET_BASE] = target_base;
      bits[`RDS_DESC_QUERY_WINDOW] = query_window;
      bits[`RDS_DESC_TARGET_WINDOW] = target_window;
      bits[`RDS_DESC_QUERY_START] = query_start;
      bits[`RDS_DESC_TARGET_START] = target_start;
      bits[`RDS_DESC_QUERY_LEN] = m[15:0];
      bits[`RDS_DESC_TARGET_LEN] = n[15:0];
      bits[`RDS_DESC_LIMIT] = limit[15:0];
      bits[`RDS_DESC_RESULT_BASE] = result_base;
      bits[`RDS_DESC_RESULT_SIZE] = result_size;
      return bits;
    endfunction

    function string describe();
      string extra = traceback ? " traceback" : "";
      if (screen) extra = {extra, $sformatf(" screen E=%0d", limit)};
      return $sformatf("%s %s %s%s M=%0d N=%0d set=%0d", name, mode_name(mode),
                       alphabet_name(alphabet), extra, m, n, set);
    endfunction
  endclass

  // Screening outcome of a record, as text for progress lines
  function automatic string screen_outcome(logic [`RDS_CPL_W-1:0] record);
    if (!cpl_field(record, CPL_SCREENED)) return "not screened";
    if (cpl_field(record, CPL_FILTERED))
      return $sformatf("filtered, B=%0d", cpl_field(record, CPL_BOUND));
    return $sformatf("passed%s, B=%0d", cpl_field(record, CPL_INCOMPLETE) ? " incomplete" : "",
                     cpl_field(record, CPL_BOUND));
  endfunction

  // Length difference D of the column and row axes
  function automatic int length_gap(int m, int n);
    return m > n ? m - n : n - m;
  endfunction

  // Error reports and the verdict
  class reporter;
    string test_name = "";
    string seed_name = "";
    int errors = 0;
    int max_errors = 5;
    int jobs_checked = 0;

    function void fail(string reason);
      $display("tb_top: FAIL test=%s seed=%s errors=%0d jobs=%0d cycle=%0d (%s)", test_name,
               seed_name, errors, jobs_checked, memory.cycle, reason);
      $fatal(1, "tb_top: %s failed", test_name);
    endfunction

    function void error(string text);
      errors++;
      $display("tb_top: ERROR test=%s seed=%s cycle=%0d %s", test_name, seed_name, memory.cycle,
               text);
      if (errors >= max_errors) fail("too many errors");
    endfunction

    function void mismatch(job_item job, string field, longint expected, longint seen);
      string where = $sformatf("queue=%0d job=%0d seq=%0d (%s)", job.queue, job.index, job.seq,
                               job.describe());
      errors++;
      $display("tb_top: MISMATCH test=%s seed=%s %s field=%s expected=%0d seen=%0d", test_name,
               seed_name, where, field, expected, seen);
      if (errors >= max_errors) fail("too many mismatches");
    endfunction
  endclass

  reporter report = new();

  // Sequence helpers
  function automatic void random_sequence(rng_t rng, int alphabet, int length, ref int symbols[]);
    symbols = new[length];
    foreach (symbols[k]) symbols[k] = alphabet ? rng.below(ALPHA) : rng.below(4);
  endfunction

  // Copy with substitutions, insertions and deletions at about percent of the sites
  function automatic void mutate(rng_t rng, int alphabet, int percent, const ref int source[],
                                 ref int result[]);
    int out[$];
    int symbols = alphabet ? ALPHA : 4;
    foreach (source[k]) begin
      if (rng.below(1000) < percent * 10) begin
        case (rng.below(4))
          0, 1: out.push_back((source[k] + 1 + rng.below(symbols - 1)) % symbols);
          2: begin
            out.push_back(source[k]);
            out.push_back(rng.below(symbols));
          end
          default: ;
        endcase
      end else begin
        out.push_back(source[k]);
      end
    end
    if (out.size() == 0) out.push_back(rng.below(symbols));
    result = new[out.size()];
    foreach (out[k]) result[k] = out[k];
  endfunction

  // Bytes of a window holding its residues
  function automatic longint unsigned window_bytes(int alphabet, int window);
    return alphabet ? longint'(window) : longint'((window + 3) / 4);
  endfunction

  // Register map of the specification, written apart from the RTL's defines
  class reg_spec;
    string name;
    logic [15:0] addr;
    logic [31:0] reset_value;
    logic [31:0] fixed;
    logic [31:0] writable;
    logic [31:0] clearable;
    bit starts_work;
    bit matrix;

    function new(string reg_name, logic [15:0] address, logic [31:0] value, logic [31:0] rw_bits,
                 logic [31:0] w1c_bits, bit has_effect);
      name = reg_name;
      addr = address;
      reset_value = value;
      fixed = 32'hFFFF_FFFF;
      writable = rw_bits;
      clearable = w1c_bits;
      starts_work = has_effect;
      matrix = 1'b0;
    endfunction

    // Value read after a write of data to a register at its reset value
    function logic [31:0] after_write(logic [31:0] data);
      logic [31:0] value = (data & writable) | (reset_value & ~writable & ~clearable);
      if (matrix) for (int k = 0; k < 4; k++) value[8*k+7] = data[8*k+6];
      return value;
    endfunction
  endclass

  typedef reg_spec reg_spec_list[$];

  function automatic reg_spec reg_entry(string name, logic [15:0] address, logic [31:0] value,
                                        logic [31:0] rw_bits, logic [31:0] w1c_bits = 32'h0,
                                        bit has_effect = 1'b0);
    reg_spec entry = new(name, address, value, rw_bits, w1c_bits, has_effect);
    return entry;
  endfunction

  // Every listed register with its reset value; unlisted bits read as 0
  function automatic reg_spec_list spec_registers();
    reg_spec_list map;
    reg_spec entry;

    // Global registers and statistics
    map.push_back(reg_entry("ID", 16'h0000, 32'h5244_5357, 32'h0));
    // Release 1.0
    map.push_back(reg_entry("VERSION", 16'h0004, 32'h0000_0100, 32'h0));
    entry = reg_entry("CONFIG", 16'h0008, 32'h0D08_1004, 32'h0);
    entry.fixed = 32'h00FF_FFFF;
    map.push_back(entry);
    map.push_back(reg_entry("CTRL", 16'h0010, 32'h0, 32'h1));
    map.push_back(reg_entry("STATUS", 16'h0014, 32'h1, 32'h0));
    map.push_back(reg_entry("PARTITION", 16'h0020, 32'h0, 32'h7, 32'h0, 1'b1));
    map.push_back(reg_entry("PART_STATUS", 16'h0024, 32'h0, 32'h0, 32'h200));
    map.push_back(reg_entry("IRQ_STATUS", 16'h0040, 32'h0, 32'h0, 32'h1_FFFF));
    map.push_back(reg_entry("IRQ_ENABLE", 16'h0044, 32'h0, 32'h1_FFFF));
    for (int a = 0; a < 4; a++) begin
      map.push_back(reg_entry($sformatf("STAT_BUSY[%0d]", a), 16'h0080 + 16'(4 * a), 32'h0,
                              32'h0));
      map.push_back(reg_entry($sformatf("STAT_CELLS[%0d]", a), 16'h0090 + 16'(4 * a), 32'h0,
                              32'h0));
    end
    map.push_back(reg_entry("STAT_JOBS", 16'h00A0, 32'h0, 32'h0));
    map.push_back(reg_entry("STAT_PUBLISH_REJECTS", 16'h00A4, 32'h0, 32'h0));
    map.push_back(reg_entry("STAT_IGNORED", 16'h00A8, 32'h0, 32'h0));
    map.push_back(reg_entry("STAT_TRAPS", 16'h00AC, 32'h0, 32'h0));
    map.push_back(reg_entry("STAT_SCREENED", 16'h00B0, 32'h0, 32'h0));
    map.push_back(reg_entry("STAT_FILTERED", 16'h00B4, 32'h0, 32'h0));

    // Queue registers
    for (int q = 0; q < 16; q++) begin
      logic [15:0] base = 16'h1000 + 16'(16'h40 * q);
      string queue_name = $sformatf("queue %0d ", q);
      map.push_back(reg_entry({queue_name, "DESC_BASE_LO"}, base + 16'h00, 32'h0, 32'hFFFF_FFC0));
      map.push_back(reg_entry({queue_name, "DESC_BASE_HI"}, base + 16'h04, 32'h0, 32'hFFFF_FFFF));
      map.push_back(reg_entry({queue_name, "CPL_BASE_LO"}, base + 16'h08, 32'h0, 32'hFFFF_FFC0));
      map.push_back(reg_entry({queue_name, "CPL_BASE_HI"}, base + 16'h0C, 32'h0, 32'hFFFF_FFFF));
      map.push_back(reg_entry({queue_name, "RING_SIZE"}, base + 16'h10, 32'h0, 32'h0000_0F0F));
      map.push_back(reg_entry({queue_name, "DESC_PROD"}, base + 16'h14, 32'h0, 32'h0000_FFFF));
      map.push_back(reg_entry({queue_name, "FETCH"}, base + 16'h18, 32'h0, 32'h0));
      map.push_back(reg_entry({queue_name, "CPL_PROD"}, base + 16'h1C, 32'h0, 32'h0));
      map.push_back(reg_entry({queue_name, "CPL_CONS"}, base + 16'h20, 32'h0, 32'h0000_FFFF));
      map.push_back(reg_entry({queue_name, "CTRL"}, base + 16'h24, 32'h0, 32'h1, 32'h0, 1'b1));
      map.push_back(reg_entry({queue_name, "STATUS"}, base + 16'h28, 32'h0, 32'h0, 32'h100));
      map.push_back(reg_entry({queue_name, "STEER"}, base + 16'h2C, q % 4, 32'h3));
      map.push_back(reg_entry({queue_name, "COALESCE"}, base + 16'h30, 32'h1, 32'hFFFF_FFFF));
      map.push_back(reg_entry({queue_name, "TRAP_INFO"}, base + 16'h34, 32'h0, 32'h0));
      map.push_back(reg_entry({queue_name, "TRAP_POS"}, base + 16'h38, 32'h0, 32'h0));
      map.push_back(reg_entry({queue_name, "TRAP_SCORE"}, base + 16'h3C, 32'h0, 32'h0));
    end

    // Profile staging and parameter sets
    for (int a = 0; a < 32; a++)
    for (int w = 0; w < 8; w++) begin
      entry = reg_entry($sformatf("MATRIX row %0d word %0d", a, w), 16'h4000 + 16'(32 * a + 4 * w),
                        32'h0, 32'h7F7F_7F7F);
      entry.matrix = 1'b1;
      map.push_back(entry);
    end
    map.push_back(reg_entry("GAPS", 16'h4400, 32'h0, 32'h3F3F_3F3F));
    map.push_back(reg_entry("PUBLISH", 16'h4404, 32'h0, 32'h7, 32'h0, 1'b1));
    for (int set = 0; set < 8; set++)
    map.push_back(reg_entry($sformatf("SET_STATUS[%0d]", set), 16'h4420 + 16'(4 * set), 32'h0,
                            32'h0));
    return map;
  endfunction

  // Compare one define of the RTL with the specification's value
  function automatic int define_differs(string name, longint unsigned seen,
                                        longint unsigned expected);
    if (seen == expected) return 0;
    $display("tb_top: ERROR define %s is 0x%0h, the specification gives 0x%0h", name, seen,
             expected);
    return 1;
  endfunction

  // Register defines that the testbench takes from the RTL, against the specification
  function automatic int map_differences();
    int count = 0;
    logic [31:0] probe;

    // Global addresses
    count += define_differs("RDS_REG_ID", `RDS_REG_ID, 16'h0000);
    count += define_differs("RDS_REG_VERSION", `RDS_REG_VERSION, 16'h0004);
    count += define_differs("RDS_REG_CONFIG", `RDS_REG_CONFIG, 16'h0008);
    count += define_differs("RDS_REG_CTRL", `RDS_REG_CTRL, 16'h0010);
    count += define_differs("RDS_REG_STATUS", `RDS_REG_STATUS, 16'h0014);
    count += define_differs("RDS_REG_PARTITION", `RDS_REG_PARTITION, 16'h0020);
    count += define_differs("RDS_REG_PART_STATUS", `RDS_REG_PART_STATUS, 16'h0024);
    count += define_differs("RDS_REG_IRQ_STATUS", `RDS_REG_IRQ_STATUS, 16'h0040);
    count += define_differs("RDS_REG_IRQ_ENABLE", `RDS_REG_IRQ_ENABLE, 16'h0044);
    count += define_differs("RDS_REG_STAT_BUSY", `RDS_REG_STAT_BUSY, 16'h0080);
    count += define_differs("RDS_REG_STAT_CELLS", `RDS_REG_STAT_CELLS, 16'h0090);
    count += define_differs("RDS_REG_STAT_JOBS", `RDS_REG_STAT_JOBS, 16'h00A0);
    count += define_differs("RDS_REG_STAT_PUBLISH_REJECTS", `RDS_REG_STAT_PUBLISH_REJECTS,
                            16'h00A4);
    count += define_differs("RDS_REG_STAT_IGNORED", `RDS_REG_STAT_IGNORED, 16'h00A8);
    count += define_differs("RDS_REG_STAT_TRAPS", `RDS_REG_STAT_TRAPS, 16'h00AC);
    count += define_differs("RDS_REG_STAT_SCREENED", `RDS_REG_STAT_SCREENED, 16'h00B0);
    count += define_differs("RDS_REG_STAT_FILTERED", `RDS_REG_STAT_FILTERED, 16'h00B4);
    count += define_differs("RDS_REG_QUEUE", `RDS_REG_QUEUE, 16'h1000);
    count += define_differs("RDS_REG_QUEUE_STRIDE", `RDS_REG_QUEUE_STRIDE, 16'h0040);
    count += define_differs("RDS_REG_MATRIX", `RDS_REG_MATRIX, 16'h4000);
    count += define_differs("RDS_REG_GAPS", `RDS_REG_GAPS, 16'h4400);
    count += define_differs("RDS_REG_PUBLISH", `RDS_REG_PUBLISH, 16'h4404);
    count += define_differs("RDS_REG_SET_STATUS", `RDS_REG_SET_STATUS, 16'h4420);
    count += define_differs("RDS_ID_VALUE", `RDS_ID_VALUE, 32'h5244_5357);

    // Queue offsets
    count += define_differs("RDS_QREG_DESC_BASE_LO", `RDS_QREG_DESC_BASE_LO, 6'h00);
    count += define_differs("RDS_QREG_DESC_BASE_HI", `RDS_QREG_DESC_BASE_HI, 6'h04);
    count += define_differs("RDS_QREG_CPL_BASE_LO", `RDS_QREG_CPL_BASE_LO, 6'h08);
    count += define_differs("RDS_QREG_CPL_BASE_HI", `RDS_QREG_CPL_BASE_HI, 6'h0C);
    count += define_differs("RDS_QREG_RING_SIZE", `RDS_QREG_RING_SIZE, 6'h10);
    count += define_differs("RDS_QREG_DESC_PROD", `RDS_QREG_DESC_PROD, 6'h14);
    count += define_differs("RDS_QREG_FETCH", `RDS_QREG_FETCH, 6'h18);
    count += define_differs("RDS_QREG_CPL_PROD", `RDS_QREG_CPL_PROD, 6'h1C);
    count += define_differs("RDS_QREG_CPL_CONS", `RDS_QREG_CPL_CONS, 6'h20);
    count += define_differs("RDS_QREG_CTRL", `RDS_QREG_CTRL, 6'h24);
    count += define_differs("RDS_QREG_STATUS", `RDS_QREG_STATUS, 6'h28);
    count += define_differs("RDS_QREG_STEER", `RDS_QREG_STEER, 6'h2C);
    count += define_differs("RDS_QREG_COALESCE", `RDS_QREG_COALESCE, 6'h30);
    count += define_differs("RDS_QREG_TRAP_INFO", `RDS_QREG_TRAP_INFO, 6'h34);
    count += define_differs("RDS_QREG_TRAP_POS", `RDS_QREG_TRAP_POS, 6'h38);
    count += define_differs("RDS_QREG_TRAP_SCORE", `RDS_QREG_TRAP_SCORE, 6'h3C);

    // Field positions, as the mask each one covers
    probe = '0;
    probe[`RDS_CONFIG_ARRAYS] = '1;
    count += define_differs("RDS_CONFIG_ARRAYS", probe, 32'h0000_00FF);
    probe = '0;
    probe[`RDS_CONFIG_QUEUES] = '1;
    count += define_differs("RDS_CONFIG_QUEUES", probe, 32'h0000_FF00);
    probe = '0;
    probe[`RDS_CONFIG_SETS] = '1;
    count += define_differs("RDS_CONFIG_SETS", probe, 32'h00FF_0000);
    probe = '0;
    probe[`RDS_CONFIG_TB_DEPTH_LOG2] = '1;
    count += define_differs("RDS_CONFIG_TB_DEPTH_LOG2", probe, 32'hFF00_0000);
    probe = '0;
    probe[`RDS_STATUS_ACTIVE] = '1;
    probe[`RDS_STATUS_IDLE] = 1'b1;
    count += define_differs("RDS_STATUS fields", probe, 32'h0000_00F1);
    probe = '0;
    probe[`RDS_PART_STATUS_CURRENT] = '1;
    probe[`RDS_PART_STATUS_PENDING] = 1'b1;
    probe[`RDS_PART_STATUS_REJECTED] = 1'b1;
    count += define_differs("RDS_PART_STATUS fields", probe, 32'h0000_0307);
    probe = '0;
    probe[`RDS_IRQ_QUEUES] = '1;
    probe[`RDS_IRQ_RECONF] = 1'b1;
    count += define_differs("RDS_IRQ fields", probe, 32'h0001_FFFF);
    probe = '0;
    probe[`RDS_QRING_SIZE_DESC] = '1;
    probe[`RDS_QRING_SIZE_CPL] = '1;
    count += define_differs("RDS_QRING_SIZE fields", probe, 32'h0000_0F0F);
    probe = '0;
    probe[`RDS_FETCH_SEQ] = '1;
    count += define_differs("RDS_FETCH_SEQ", probe, 32'hFFFF_0000);
    probe = '0;
    probe[`RDS_QCTRL_ENABLE] = 1'b1;
    count += define_differs("RDS_QCTRL_ENABLE", probe, 32'h1);
    probe = '0;
    probe[`RDS_QCTRL_RESUME] = 1'b1;
    count += define_differs("RDS_QCTRL_RESUME", probe, 32'h2);
    probe = '0;
    probe[`RDS_QCTRL_SKIP] = 1'b1;
    count += define_differs("RDS_QCTRL_SKIP", probe, 32'h4);
    probe = '0;
    probe[`RDS_QCTRL_RESET] = 1'b1;
    count += define_differs("RDS_QCTRL_RESET", probe, 32'h8);
    probe = '0;
    probe[`RDS_QSTATUS_STATE] = '1;
    probe[`RDS_QSTATUS_PARKED] = 1'b1;
    probe[`RDS_QSTATUS_PARKED_BAND] = '1;
    probe[`RDS_QSTATUS_STEER_PENDING] = 1'b1;
    count += define_differs("RDS_QSTATUS read-only fields", probe, 32'h0000_00F7);
    probe = '0;
    probe[`RDS_QSTATUS_IGNORED] = 1'b1;
    count += define_differs("RDS_QSTATUS_IGNORED", probe, 32'h0000_0100);
    probe = '0;
    probe[`RDS_COALESCE_TIMER] = '1;
    count += define_differs("RDS_COALESCE_TIMER", probe, 32'hFFFF_FF00);
    probe = '0;
    probe[`RDS_TRAP_INFO_CAUSE] = '1;
    probe[`RDS_TRAP_INFO_LAST_OK] = 1'b1;
    probe[`RDS_TRAP_INFO_RECORD_FAILED] = 1'b1;
    probe[`RDS_TRAP_INFO_INDEX] = '1;
    count += define_differs("RDS_TRAP_INFO fields", probe, 32'hFFFF_003F);
    probe = '0;
    probe[`RDS_TRAP_POS_SEQ] = '1;
    count += define_differs("RDS_TRAP_POS_SEQ", probe, 32'hFFFF_0000);
    probe = '0;
    probe[`RDS_GAPS_Q1] = '1;
    probe[`RDS_GAPS_E1] = '1;
    probe[`RDS_GAPS_Q2] = '1;
    probe[`RDS_GAPS_E2] = '1;
    count += define_differs("RDS_GAPS fields", probe, 32'h3F3F_3F3F);
    probe = '0;
    probe[`RDS_PUBLISH_SET] = '1;
    probe[`RDS_PUBLISH_REJECTED] = 1'b1;
    probe[`RDS_PUBLISH_BUSY] = 1'b1;
    count += define_differs("RDS_PUBLISH fields", probe, 32'h0000_0307);
    probe = '0;
    probe[`RDS_SET_STATUS_COUNT] = '1;
    probe[`RDS_SET_STATUS_VALID] = 1'b1;
    probe[`RDS_SET_STATUS_BUSY] = 1'b1;
    count += define_differs("RDS_SET_STATUS fields", probe, 32'h0000_03FF);
    return count;
  endfunction

  `include "top_tb_axil.svh"
  `include "top_tb_sw.svh"

endpackage
