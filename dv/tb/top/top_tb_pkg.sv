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
        default:
        return longint'({record[15:11], record[95:84]}) | longint'(|record[511:416]) << 20;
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
      bits[`RDS_DESC_RESULT_BASE] = result_base;
      bits[`RDS_DESC_RESULT_SIZE] = result_size;
      return bits;
    endfunction

    function string describe();
      string extra = traceback ? " traceback" : "";
      return $sformatf("%s %s %s%s M=%0d N=%0d set=%0d", name, mode_name(mode),
                       alphabet_name(alphabet), extra, m, n, set);
    endfunction
  endclass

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

  `include "top_tb_axil.svh"
  `include "top_tb_sw.svh"

endpackage
