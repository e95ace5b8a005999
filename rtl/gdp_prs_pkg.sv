// Gerlach-DPRS parser types

package gdp_prs_pkg;

  import gdp_pkg::*;

  // Window geometry
  localparam int unsigned WIN_BYTES = 256;
  localparam int unsigned WIN_W = 8 * WIN_BYTES;
  localparam int unsigned WIN_BEATS = WIN_BYTES / BEAT_BYTES;
  localparam int unsigned POS_W = 8;
  localparam int unsigned PKT_LEN_W = 9;
  localparam int unsigned BEAT_IDX_W = 2;

  // Parse limits
  localparam int unsigned NUM_STAGES = 5;
  localparam int unsigned LOOKUPS_PER_STAGE = 2;
  localparam int unsigned MAX_LOOKUPS = NUM_STAGES * LOOKUPS_PER_STAGE;
  localparam int unsigned LOOKUP_CNT_W = 4;
  localparam int unsigned NUM_KEY_BYTES = 4;
  localparam int unsigned KEY_OFF_W = 6;
  localparam int unsigned STATE_W = 8;
  localparam int unsigned HDR_LEN_FULL_W = 12;

  // TCAM geometry
  localparam int unsigned NUM_ENTRIES = 64;
  localparam int unsigned ENTRY_IDX_W = 6;
  localparam int unsigned KEY_W = 1 + STATE_W + 8 * NUM_KEY_BYTES;

  // Turn phases of the four-cycle stage rhythm
  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] PH_Y_COMPARE_A = 2'd1;
  localparam logic [PHASE_W-1:0] PH_Y_COMPARE_B = 2'd3;
  localparam logic [PHASE_W-1:0] PH_X_WINDOW = 2'd2;
  localparam logic [PHASE_W-1:0] PH_X_STATE = 2'd3;
  localparam logic [PHASE_W-1:0] PH_Y_HANDOFF = 2'd0;

  // APB
  localparam logic [31:0] PRS_ID_VALUE = 32'h4750_0001;

  // Lookup key, key byte k in bits 8k + 7 to 8k
  typedef struct packed {
    logic                          gen;
    logic [STATE_W-1:0]            state;
    logic [NUM_KEY_BYTES-1:0][7:0] bytes;
  } key_t;

  // Header length source
  typedef enum logic [1:0] {
    LEN_CONST     = 2'd0,
    LEN_LO_NIBBLE = 2'd1,
    LEN_HI_NIBBLE = 2'd2,
    LEN_BYTE_X8   = 2'd3
  } len_mode_e;

  // Action word of one entry
  typedef struct packed {
    logic [7:0]                              l4_proto;
    logic [KEY_OFF_W-1:0]                    l4_csum_off;
    logic                                    l4_udp_len;
    logic                                    l4_mark;
    logic                                    ip_v6;
    logic                                    ip_mark;
    logic                                    prog_en;
    logic [PROG_IDX_W-1:0]                   prog;
    logic                                    ext_en;
    logic [PHV_ADDR_W-1:0]                   ext_base;
    logic                                    inst_en;
    logic [SLOT_W-1:0]                       inst;
    logic                                    done;
    len_mode_e                               len_mode;
    logic [1:0]                              len_sel;
    logic [7:0]                              len_const;
    logic [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] next_off;
    logic [STATE_W-1:0]                      next_state;
  } action_t;

  localparam int unsigned ACTION_W = $bits(action_t);

  // One TCAM entry
  typedef struct packed {
    action_t          action;
    logic             valid;
    logic [KEY_W-1:0] mask;
    logic [KEY_W-1:0] value;
  } entry_t;

  // One header to extract
  typedef struct packed {
    logic                  en;
    logic [POS_W-1:0]      start;
    logic [7:0]            len;
    logic [PHV_ADDR_W-1:0] base;
  } hdr_t;

  // Parse error causes, one bit each in ERR_STATUS and on the PHV port
  typedef struct packed {
    logic upstream;
    logic odd;
    logic short_pkt;
    logic window;
    logic depth;
    logic no_match;
  } cause_t;

  localparam int unsigned CAUSE_BITS = $bits(cause_t);

  // Start of the parse, as sampled per packet
  typedef struct packed {
    logic                                    gen;
    logic [STATE_W-1:0]                      state;
    logic [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] off;
  } start_t;

  // Checksum marks
  typedef struct packed {
    logic                 l4_valid;
    logic [POS_W-1:0]     l4_start;
    logic [KEY_OFF_W-1:0] l4_csum_off;
    logic [7:0]           l4_proto;
    logic                 l4_udp_len;
    logic                 ip_valid;
    logic                 ip_v6;
    logic [POS_W-1:0]     ip_start;
  } marks_t;

  // Parse state of one packet, carried from stage to stage
  typedef struct packed {
    logic                                    valid;
    logic                                    gen;
    logic                                    done;
    logic [LOOKUP_CNT_W-1:0]                 count;
    logic [POS_W-1:0]                        pos;
    logic [STATE_W-1:0]                      state;
    logic [NUM_KEY_BYTES-1:0][KEY_OFF_W-1:0] off;
    logic [PKT_LEN_W-1:0]                    pkt_len;
    logic                                    longer;
    cause_t                                  cause;
    logic [NUM_INSTANCES-1:0]                bitmap;
    logic [PROG_IDX_W-1:0]                   prog;
    logic [PROG_IDX_W-1:0]                   err_prog;
    marks_t                                  marks;
    hdr_t [MAX_LOOKUPS-1:0]                  hdrs;
  } parse_t;

  // Checksum result
  typedef struct packed {
    logic              odd;
    logic [CSUM_W-1:0] l4_sum;
    logic [CSUM_W-1:0] l4_csum;
  } csum_t;

  // PHV fields that leave extraction with the PHV
  typedef struct packed {
    cause_t                   cause;
    logic [PROG_IDX_W-1:0]    err_prog;
    logic [PROG_IDX_W-1:0]    prog;
    logic [OFFSET_W-1:0]      offset;
    logic [NUM_INSTANCES-1:0] bitmap;
  } phv_info_t;

  // Parser events for the counters and ERR_STATUS
  typedef struct packed {
    cause_t cause;
    logic   err_pkt;
    logic   phv_out;
    logic   pkt_in;
  } prs_event_t;

endpackage
