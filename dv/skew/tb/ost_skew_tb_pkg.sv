package ost_skew_tb_pkg;

  // model
  import "DPI-C" function void skew_model_open(
    input int slots,
    input int half_taps,
    input int tuser_w
  );
  import "DPI-C" function void skew_model_step(
    input int rst_n,
    input int valid,
    input bit [255:0] data,
    input bit [63:0] user,
    input int boundary,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata,
    output int out_valid,
    output bit [255:0] out_data,
    output bit [63:0] out_user,
    output int out_ready,
    output int out_slverr,
    output int out_read_done,
    output int out_irq
  );
  import "DPI-C" function int skew_model_read_match(input int prdata);
  import "DPI-C" function int skew_model_read_expected();
  import "DPI-C" function longint skew_model_out_index();
  import "DPI-C" function longint skew_model_query(input int what);
  import "DPI-C" function int skew_model_reg(input int addr);
  import "DPI-C" function int skew_model_result_code(input int index);
  import "DPI-C" function longint skew_law_signed_ratio(
    input longint dividend,
    input longint divisor
  );

  // seeded generator
  import "DPI-C" function void skew_random_seed(input int seed);
  import "DPI-C" function int skew_random(input int range);
  import "DPI-C" function int skew_random_word();

  // plant
  import "DPI-C" function void skew_plant_seed(input int seed);
  import "DPI-C" function void skew_plant_random_lanes(
    input real skew_ps,
    input real bandwidth_fraction,
    input real gain_fraction
  );
  import "DPI-C" function void skew_plant_set_lane(
    input int  slot,
    input real skew_ps,
    input real bandwidth_fraction,
    input real gain_fraction
  );
  import "DPI-C" function real skew_plant_bandwidth_fraction(input int slot);
  import "DPI-C" function real skew_plant_skew_ps(input int slot);
  import "DPI-C" function void skew_plant_noise(input real rms_lsb);
  import "DPI-C" function void skew_plant_offset(input real lsb);
  import "DPI-C" function void skew_plant_inl_format(input int on);
  import "DPI-C" function void skew_plant_clear_tones();
  import "DPI-C" function void skew_plant_add_tone(
    input real frequency,
    input real amplitude,
    input real phase
  );
  import "DPI-C" function void skew_plant_add_multitone(
    input real low,
    input real high,
    input real rms_lsb,
    input int  count
  );
  import "DPI-C" function real skew_plant_dbfs(input real dbfs);
  import "DPI-C" function void skew_plant_start();
  import "DPI-C" function void skew_plant_word(
    output bit [255:0] data,
    output int overrange
  );

  // spur measurement of a coherent capture
  import "DPI-C" function void skew_spur_clear();
  import "DPI-C" function void skew_spur_push(input bit [255:0] data);
  import "DPI-C" function int skew_spur_save(input string path);
  import "DPI-C" function real skew_spur_worst(
    input int bin,
    input int samples
  );

  // model queries
  localparam int QUERY_CYCLE = 0;
  localparam int QUERY_ARMED = 1;
  localparam int QUERY_UPDATE_BUSY = 2;
  localparam int QUERY_BLOCK_RUNNING = 3;
  localparam int QUERY_GENERATION = 4;
  localparam int QUERY_COMMITS = 5;
  localparam int QUERY_RESULTS = 6;
  localparam int QUERY_LAST_RESULT = 7;
  localparam int QUERY_TO_RESULT = 8;

  // statistics window, byte offsets from ADDR_STATS
  localparam int STATS_LAG1 = 'h080;
  localparam int STATS_SUM = 'h180;
  localparam int STATS_PARITY = 'h200;
  localparam int STATS_SENS = 'h280;
  localparam int STATS_K1 = STATS_SENS + 8 * 5;
  localparam int STATS_CLIP = 'h2C0;
  localparam int STATS_WORDS = 'h2C8;


  // word sources
  typedef enum int {
    SOURCE_RANDOM,
    SOURCE_CODES,
    SOURCE_CONSTANT,
    SOURCE_PLANT
  } source_e;

  // CTRL fields
  localparam int unsigned CTRL_ADAPT = 32'h1;
  localparam int unsigned CTRL_BYPASS = 32'h2;
  localparam int unsigned CTRL_RESTART = 32'h4;
  localparam int unsigned CTRL_POLICY = 32'h100;

  localparam int unsigned CMD_COMMIT = 32'h1;
  localparam int unsigned CMD_REVERT = 32'h2;
  localparam int unsigned CMD_CANCEL = 32'h4;

  // a settings register: address, reset value and writable bits
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_field_t;

  // INL engine format: overrange flag of slot s in tuser bit 17 + s
  localparam int unsigned INL_OVERRANGE_POSITION = 17;

  function automatic string code_name(input int code);
    case (code)
      0: return "NONE";
      1: return "UPDATED";
      2: return "NARROWBAND";
      3: return "DISCARDED";
      4: return "CLIPPING";
      5: return "LOW_ACTIVITY";
      6: return "LOCKED";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

endpackage
