// Gerlach-DPRS shared types

package gdp_pkg;

  // PHV geometry
  localparam int unsigned PHV_BYTES = 224;
  localparam int unsigned PHV_W = 8 * PHV_BYTES;
  localparam int unsigned PHV_WORDS = PHV_BYTES / 2;
  localparam int unsigned PHV_ADDR_W = 8;
  localparam int unsigned WORD_ADDR_W = 7;

  // Stream geometry
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned COUNT_W = 7;

  // Header limits
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned NUM_INSTANCES = 32;
  localparam int unsigned MAX_HDR_BYTES = 192;
  localparam int unsigned HDR_LEN_W = 8;
  localparam int unsigned MAX_HDR_BEATS = MAX_HDR_BYTES / BEAT_BYTES;
  localparam int unsigned HDR_BEAT_W = 2;
  localparam int unsigned LEN_M1_W = 6;
  localparam int unsigned OFFSET_W = 8;

  // Programs and banks
  localparam int unsigned NUM_PROGS = 16;
  localparam int unsigned PROG_IDX_W = 4;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned TABLE_DEPTH = NUM_BANKS * NUM_PROGS;
  localparam int unsigned TABLE_ADDR_W = 5;

  // Checksums and growth
  localparam int unsigned CSUM_W = 16;
  localparam int unsigned GROWTH_W = 12;

  // Frame length
  localparam int unsigned MAX_LEN_W = 14;
  localparam int unsigned MAX_LEN_RESET = 9344;
  localparam int unsigned MAX_LEN_MIN = 64;

  // Queue depths
  localparam int unsigned OFFSET_QUEUE_DEPTH = 16;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] ID_VALUE = 32'h4744_0100;

  // One emit slot as stored in the program word
  typedef struct packed {
    logic [LEN_M1_W-1:0]   len_m1;
    logic [PHV_ADDR_W-1:0] base;
    logic                  pop;
    logic                  push;
    logic [SLOT_W-1:0]     index;
  } slot_t;

  // Checksum and length policy
  typedef struct packed {
    logic              tunnel;
    logic              ph_ipv6;
    logic [SLOT_W-1:0] ph_slot;
    logic              udp_len;
    logic              udp_csum;
    logic [SLOT_W-1:0] udp_slot;
    logic              ip4b_len;
    logic              ip4b_csum;
    logic [SLOT_W-1:0] ip4b_slot;
    logic              ip4a_len;
    logic              ip4a_csum;
    logic [SLOT_W-1:0] ip4a_slot;
  } policy_t;

  // Program word, slot 0 in the low bits
  typedef struct packed {
    policy_t               policy;
    slot_t [NUM_SLOTS-1:0] slots;
  } prog_t;

  localparam int unsigned PROG_BITS = $bits(prog_t);
  localparam int unsigned TILE_BITS = 46;
  localparam int unsigned NUM_TILES = (PROG_BITS + TILE_BITS - 1) / TILE_BITS;
  localparam int unsigned TABLE_W = NUM_TILES * TILE_BITS;

  // PHV metadata
  typedef struct packed {
    logic [CSUM_W-1:0]        l4_sum;
    logic [CSUM_W-1:0]        l4_csum;
    logic [OFFSET_W-1:0]      offset;
    logic [PROG_IDX_W-1:0]    prog;
    logic [NUM_INSTANCES-1:0] bitmap;
  } meta_t;

  // Error causes, one bit each in ERR_STATUS and on the control path
  typedef struct packed {
    logic no_prog;
    logic trunc;
    logic tkeep;
    logic in_err;
    logic len_wrap;
    logic udp_zero;
    logic runt;
    logic hdr_over;
  } err_t;

  localparam int unsigned ERR_BITS = $bits(err_t);

  // Field patch written into the PHV ahead of the head
  typedef struct packed {
    logic                   en;
    logic [WORD_ADDR_W-1:0] word;
    logic [15:0]            value;
  } patch_t;

  localparam int unsigned NUM_PATCHES = 6;

  // Patch slots
  localparam int unsigned PATCH_IP4A_LEN = 0;
  localparam int unsigned PATCH_IP4A_CSUM = 1;
  localparam int unsigned PATCH_IP4B_LEN = 2;
  localparam int unsigned PATCH_IP4B_CSUM = 3;
  localparam int unsigned PATCH_UDP_LEN = 4;
  localparam int unsigned PATCH_UDP_CSUM = 5;

  // Per-packet control that rides with the first header beat
  typedef struct packed {
    err_t                 err;
    logic [OFFSET_W-1:0]  offset;
    logic [HDR_LEN_W-1:0] hdr_len;
  } pkt_ctrl_t;

  // Slot state presented to the crossbar at the head
  typedef struct packed {
    logic [NUM_SLOTS-1:0]                 emitted;
    logic [NUM_SLOTS-1:0][HDR_LEN_W-1:0]  offset;
    logic [NUM_SLOTS-1:0][PHV_ADDR_W-1:0] delta;
    logic [HDR_LEN_W-1:0]                 hdr_len;
  } hdr_map_t;

  // Header beat from the crossbar to the merger
  typedef struct packed {
    pkt_ctrl_t         ctrl;
    logic              first;
    logic              last;
    logic [BEAT_W-1:0] data;
  } hdr_beat_t;

  // Output beat from the merger to the framer
  typedef struct packed {
    err_t               err;
    logic               last;
    logic [COUNT_W-1:0] count;
    logic [BEAT_W-1:0]  data;
  } out_beat_t;

  // Framer events for the counters and ERR_STATUS
  typedef struct packed {
    err_t err;
    logic err_pkt;
    logic trunc;
    logic drop;
    logic pkt_out;
  } frame_event_t;

  // Ones-complement add with end-around carry
  function automatic logic [15:0] ones_add;
    input logic [15:0] a;
    input logic [15:0] b;
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

endpackage
