// ============================================================================
// agr_pkg.sv: shared types, widths and encodings
// ============================================================================
package agr_pkg;

  // ==========================================================================
  // 25GMII
  // ==========================================================================
  localparam int LANES = 8;
  localparam int DATA_W = 64;
  localparam int CTRL_W = 8;
  localparam int LANE_W = DATA_W / LANES;

  localparam logic [7:0] CH_IDLE = 8'h07;
  localparam logic [7:0] CH_SEQ = 8'h9C;
  localparam logic [7:0] CH_START = 8'hFB;
  localparam logic [7:0] CH_TERM = 8'hFD;
  localparam logic [7:0] CH_ERROR = 8'hFE;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hD5;

  // lane n is data[8n+7:8n] with ctrl[n]; lane 0 goes first on the wire
  typedef struct packed {
    logic [CTRL_W-1:0] ctrl;
    logic [DATA_W-1:0] data;
  } gmii_word_t;

  localparam gmii_word_t GMII_IDLE = '{ctrl: 8'hFF, data: {LANES{CH_IDLE}}};

  // lane order reversed, for big-endian fields carried across a word
  function automatic logic [DATA_W-1:0] swap_bytes(logic [DATA_W-1:0] value);
    logic [DATA_W-1:0] swapped;
    for (int lane = 0; lane < LANES; lane++) begin
      swapped[DATA_W-LANE_W*(lane+1)+:LANE_W] = value[LANE_W*lane+:LANE_W];
    end
    return swapped;
  endfunction

  // Line offset of a frame byte: frame byte index plus 4 for a start in
  // lane 4. Bits 2:0 give the lane and the upper bits the data word index,
  // where data word 0 is the word after the start word.
  localparam int LOFF_W = 11;
  localparam int WIDX_W = 8;
  typedef logic [LOFF_W-1:0] loff_t;
  typedef logic [WIDX_W-1:0] widx_t;

  // ==========================================================================
  // Time formats
  // ==========================================================================
  localparam int CORR_W = 64;
  localparam int SEC_W = 48;
  localparam int NSEC_W = 30;
  localparam int FRAC_W = 32;
  localparam int INCR_NS_W = 2;
  localparam int HINT_W = 32;
  localparam int LAT_W = 24;
  localparam int ASYM_W = 28;

  localparam logic [NSEC_W-1:0] NSEC_PER_SEC = 30'd1_000_000_000;

  // residence counter and correction operands, 2^-16 ns, modulo 2^64
  typedef logic [CORR_W-1:0] corr_t;
  typedef logic [SEC_W-1:0] sec_t;
  typedef logic [NSEC_W-1:0] nsec_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [HINT_W-1:0] hint_t;
  typedef logic [LAT_W-1:0] latency_t;
  typedef logic signed [ASYM_W-1:0] asym_t;

  typedef struct packed {
    sec_t  sec;
    nsec_t nsec;
    frac_t frac;
  } tod_t;

  // time of day rounded to the nanosecond (originTimestamp value)
  typedef struct packed {
    sec_t  sec;
    nsec_t nsec;
  } tod_ns_t;

  typedef struct packed {
    logic [INCR_NS_W-1:0] nsec;
    frac_t                frac;
  } incr_t;

  // 2.56 ns per core cycle
  localparam incr_t INCR_NOMINAL = '{nsec: 2'd2, frac: 32'h8F5C_28F6};

  // ==========================================================================
  // Actions and settings
  // ==========================================================================
  typedef enum logic [1:0] {
    OP_PASS   = 2'd0,
    OP_SUB    = 2'd1,
    OP_ADD    = 2'd2,
    OP_INSERT = 2'd3
  } op_e;

  typedef struct packed {
    logic enqueue;
    op_e  op;
    logic asym;
  } action_t;

  localparam int EVENT_TYPES = 4;

  // active settings of one port and direction, actions indexed by messageType
  typedef struct packed {
    latency_t                  latency;
    asym_t                     asym;
    action_t [EVENT_TYPES-1:0] actions;
  } path_settings_t;

  localparam path_settings_t SETTINGS_RESET = '0;

  // ==========================================================================
  // Frame descriptor
  // ==========================================================================
  typedef enum logic [1:0] {
    CLASS_NONE = 2'd0,
    CLASS_L2   = 2'd1,
    CLASS_IPV4 = 2'd2,
    CLASS_IPV6 = 2'd3
  } class_e;

  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_QINQ = 16'h88A8;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [15:0] ETH_PTP = 16'h88F7;
  localparam logic [15:0] UDP_PTP_EVENT = 16'd319;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IP6_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] IP6_DEST_OPTS = 8'd60;

  // PTP header field offsets and sizes
  localparam int PTP_TYPE = 0;
  localparam int PTP_VERSION = 1;
  localparam int PTP_LENGTH = 2;
  localparam int PTP_DOMAIN = 4;
  localparam int PTP_FLAGS = 6;
  localparam int PTP_CORR = 8;
  localparam int PTP_SEQ_ID = 30;
  localparam int PTP_ORIGIN = 34;
  localparam int PTP_CORR_BYTES = 8;
  localparam int PTP_ORIGIN_BYTES = 10;
  localparam int PTP_MIN_LENGTH = 44;
  localparam int TWO_STEP_BIT = 1;

  localparam int MIN_EDIT_FRAME = 64;

  typedef struct packed {
    class_e      cls;        // CLASS_NONE unless an event message candidate
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic        two_step;
    logic [15:0] seq_id;
    logic [7:0]  ptp_off;    // line offset of the PTP header
    loff_t       csum_off;   // line offset of the UDP checksum or IPv6 trailer
    logic        csum_zero;  // IPv4 UDP checksum received as zero
    logic        trailer;    // IPv6 trailer present
    logic        malformed;  // candidate that must not be edited
  } frame_desc_t;

  // ==========================================================================
  // Per-frame counter events
  // ==========================================================================
  typedef struct packed {
    logic edited;
    logic skipped;
    logic errored;
  } path_events_t;

  // ==========================================================================
  // Time followers
  // ==========================================================================
  // residence counter bits that cross to the receive domains in Gray code
  localparam int RES_GRAY_LSB = 18;
  localparam int RES_GRAY_W = 12;
  localparam int EPOCH_W = 2;

  typedef logic [RES_GRAY_W-1:0] res_gray_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  typedef struct packed {
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [15:0] lock_bound;
    logic [15:0] lock_count;
  } tf_cfg_t;

  // register reset values of TF_GAIN, TF_LOCK_BOUND and TF_LOCK_COUNT
  localparam tf_cfg_t TF_CFG_RESET = '{
      kp_shift: 5'd6,
      ki_shift: 5'd14,
      lock_bound: 16'h8000,
      lock_count: 16'd4096
  };

  // ==========================================================================
  // Two-step queue
  // ==========================================================================
  // TSQ_TAG layout
  typedef struct packed {
    logic        step;
    logic        kind;      // event entry
    logic [2:0]  port;      // port, or event input
    logic        ingress;
    logic [1:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq_id;
  } tsq_tag_t;

  // TSQ_TIME layout
  typedef struct packed {
    logic [1:0] sec;
    nsec_t      nsec;
  } tsq_time_t;

  localparam int EVENT_INPUTS = 2;

  // ==========================================================================
  // Register block interface (one per sub-block)
  // ==========================================================================
  localparam int REG_ADDR_W = 12;

  typedef struct packed {
    logic                  wr;          // write strobe, one cycle
    logic                  rd;          // read strobe, one cycle
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [31:0]           wdata_held;  // wdata of the last write, from the next cycle on
  } reg_req_t;

endpackage
