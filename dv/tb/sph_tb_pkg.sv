// Top-level testbench types and knobs
package sph_tb_pkg;

  import sph_pkg::*;

  // Fabric channels; outbound ones are named from the home's side
  typedef enum int {
    CH_REQ     = 0,
    CH_RSP_IN  = 1,
    CH_DAT_IN  = 2,
    CH_SNP     = 3,
    CH_RSP_OUT = 4,
    CH_DAT_OUT = 5,
    CH_FWD     = 6
  } channel_e;

  localparam int NUM_CHANNELS = 7;

  function automatic string channel_name(channel_e channel);
    case (channel)
      CH_REQ: return "request";
      CH_RSP_IN: return "response in";
      CH_DAT_IN: return "data in";
      CH_SNP: return "snoop";
      CH_RSP_OUT: return "response out";
      CH_DAT_OUT: return "data out";
      CH_FWD: return "forward";
      default: return "unknown";
    endcase
  endfunction

  // One fabric packet. Only the fields of its channel are meaningful.
  typedef struct {
    channel_e      channel;
    int            src;
    int            dst;
    int            op;
    longint        line;
    longint        due;
    req_flit_t     req;
    rsp_in_flit_t  rsp_in;
    dat_in_flit_t  dat_in[2];
    snp_flit_t     snp;
    rsp_out_flit_t rsp_out;
    dat_out_flit_t dat_out[2];
  } packet_t;

  typedef struct {
    int unsigned delay_min[NUM_CHANNELS];
    int unsigned delay_max[NUM_CHANNELS];
    int unsigned ready_pct;          // agent-side accept probability per cycle
    int unsigned beat_gap_pct;       // idle cycle between the beats of an inbound data packet
    int unsigned snp_credit_limit;   // credits handed to the home per outbound link
    int unsigned rsp_credit_limit;
    int unsigned dat_credit_limit;
  } fabric_knobs_t;

  typedef struct {
    bit          fixed;              // every read and write response after exactly fixed_latency
    int unsigned fixed_latency;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned ready_pct;          // AR, AW and W ready probability
    int unsigned valid_pct;          // R and B offer probability per cycle
    int unsigned read_error_pct;
    int unsigned write_error_pct;
  } mem_knobs_t;

  function automatic fabric_knobs_t fabric_default_knobs();
    fabric_knobs_t knobs;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      knobs.delay_min[c] = 1;
      knobs.delay_max[c] = 1;
    end
    knobs.ready_pct = 100;
    knobs.beat_gap_pct = 0;
    knobs.snp_credit_limit = 16;
    knobs.rsp_credit_limit = 16;
    knobs.dat_credit_limit = 16;
    return knobs;
  endfunction

  function automatic mem_knobs_t mem_default_knobs();
    mem_knobs_t knobs;
    knobs.fixed = 1'b0;
    knobs.fixed_latency = 100;
    knobs.latency_min = 10;
    knobs.latency_max = 40;
    knobs.ready_pct = 100;
    knobs.valid_pct = 100;
    knobs.read_error_pct = 0;
    knobs.write_error_pct = 0;
    return knobs;
  endfunction

  // Random draws
  // A call that draws (these two, or a function built on them) goes in a
  // statement of its own or first in a condition, never on the right of && or
  // || or in an arm of ?:. Verilator can run such a call even where the left
  // operand decides, and a build with coverage counters does not, so the two
  // builds would draw different numbers from one seed.
  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

endpackage
