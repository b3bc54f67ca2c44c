// Match store definitions

package gq_match_pkg;
  import gq_pkg::*;

  localparam int unsigned ENTRY_W = $clog2(STORE_ENTRIES);
  localparam int unsigned KEY_CHUNKS = 4;

  // Allocation count per entry, wide enough that an age-out request never
  // mistakes a later owner of its entry for the one it was chosen for
  localparam int unsigned GEN_W = 2;
  localparam int unsigned CHUNK_W = 32;

  // Requesters in round-robin order
  localparam int unsigned REQUESTERS = 4;
  localparam int unsigned REQ_RX = 0;
  localparam int unsigned REQ_TX = 1;
  localparam int unsigned REQ_FUP = 2;
  localparam int unsigned REQ_AGE = 3;

  // Source FIFO depths
  localparam int unsigned LINK_FIFO_DEPTH = 8;
  localparam int unsigned FUP_FIFO_DEPTH = TEMPLATE_SLOTS;

  // Payload buffers of the ingress and egress requests. Twelve words would
  // cover a request from its push to its read in the decision stage, but 64
  // words map to the register-file macros.
  localparam int unsigned PAYLOAD_DEPTH = 64;
  localparam int unsigned PAYLOAD_AW = $clog2(PAYLOAD_DEPTH);

  // Request payload, read by the outcome stages only. A lookup keeps its body
  // timestamp in the time field.
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             time_field;
    logic [63:0]        corr;
  } gq_mload_t;

  // Ingress and egress FIFO words, which carry no slot and leave their
  // payload in the payload buffers
  typedef struct packed {
    gq_op_e                op;
    gq_key_t               key;
    logic                  ts_valid;
    logic [PAYLOAD_AW-1:0] load_addr;
  } gq_msrc_t;

  // Issued request. An engine request is always a template and has no
  // payload.
  typedef struct packed {
    gq_op_e                op;
    gq_key_t               key;
    logic                  ts_valid;
    logic [3:0]            slot;
    logic                  load_tx;
    logic [PAYLOAD_AW-1:0] load_addr;
  } gq_mlink_t;

  typedef struct packed {
    gq_key_t    key;
    logic [3:0] slot;
  } gq_mtpl_t;

  typedef struct packed {
    logic               valid;
    logic               internal;
    logic [ENTRY_W-1:0] index;
    logic [GEN_W-1:0]   gen;
    gq_mlink_t          word;
  } gq_missue_t;

  // Compare and decision stages keep the issued word
  typedef struct packed {
    logic               valid;
    logic               internal;
    logic [ENTRY_W-1:0] index;
    logic [GEN_W-1:0]   gen;
    gq_mlink_t          req;
  } gq_mcmd_t;

  // Entry data. A stored timestamp always had valid time, so its valid bit
  // is not kept.
  typedef struct packed {
    logic [3:0]         slot;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
    logic [63:0]        corr;
  } gq_mdata_t;

  // Request fields that reach the outcome stages
  typedef struct packed {
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             time_field;
    logic [63:0]        corr;
    logic [3:0]         slot;
  } gq_mpay_t;

  // Timestamp and slot chosen for the output stage
  typedef struct packed {
    logic [3:0]         slot;
    logic               ts_valid;
    logic [EPOCH_W-1:0] epoch;
    gq_ts_t             ts;
    gq_ptp_ts_t         body_ts;
  } gq_mpick_t;

  // High correction half, kept at its own bit positions
  typedef struct packed {logic [CORR_W-1:CORR_W/2] corr;} gq_mhigh_t;

  typedef enum logic [3:0] {
    OUT_NONE,
    OUT_ALLOC,
    OUT_FILL_TS,
    OUT_FILL_TPL,
    OUT_DUP_TS,
    OUT_DUP_TPL,
    OUT_FULL_TS,
    OUT_FULL_TPL,
    OUT_NO_TIME,
    OUT_MEAS,
    OUT_ORPHAN,
    OUT_AGE_TS,
    OUT_AGE_TPL
  } gq_mout_e;

  // Key chunk k of at most 32 bits
  function automatic logic [CHUNK_W-1:0] key_chunk(gq_key_t key, int unsigned k);
    logic [KEY_CHUNKS*CHUNK_W-1:0] wide;
    wide = (KEY_CHUNKS * CHUNK_W)'(key);
    return wide[k*CHUNK_W+:CHUNK_W];
  endfunction

  // Classes owned by a role
  function automatic logic role_owns(gq_role_e role, gq_mclass_e mcls);
    case (role)
      ROLE_MASTER: return (mcls == CLS_SYNC_TX) || (mcls == CLS_DREQ_RX);
      ROLE_SLAVE:  return (mcls == CLS_SYNC_RX) || (mcls == CLS_DREQ_TX);
      default:     return 1'b0;
    endcase
  endfunction

  // Lowest set bit of eight
  function automatic logic [2:0] lowest8(logic [7:0] bits);
    logic [2:0] index;
    index = '0;
    for (int i = 7; i >= 0; i--) begin
      if (bits[i]) index = 3'(i);
    end
    return index;
  endfunction

  // Lowest set bit of 64, as a group of eight and a bit inside it
  function automatic logic [ENTRY_W-1:0] lowest64(logic [STORE_ENTRIES-1:0] bits);
    logic [7:0] group_any;
    logic [2:0] group;
    for (int g = 0; g < 8; g++) group_any[g] = |bits[g*8+:8];
    group = lowest8(group_any);
    return {group, lowest8(bits[group*8+:8])};
  endfunction

  // Lowest set bit of 64 as a one-hot vector, by groups of eight
  function automatic logic [STORE_ENTRIES-1:0] first64(logic [STORE_ENTRIES-1:0] bits);
    logic [7:0] group_any;
    logic [7:0] group_first;
    logic [STORE_ENTRIES-1:0] first;
    for (int g = 0; g < 8; g++) group_any[g] = |bits[g*8+:8];
    group_first = group_any & ~(group_any - 8'd1);
    for (int g = 0; g < 8; g++) begin
      first[g*8+:8] = group_first[g] ? bits[g*8+:8] & ~(bits[g*8+:8] - 8'd1) : 8'd0;
    end
    return first;
  endfunction

  // Index of a one-hot vector
  function automatic logic [ENTRY_W-1:0] encode64(logic [STORE_ENTRIES-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (onehot[e]) index = index | ENTRY_W'(e);
    end
    return index;
  endfunction

endpackage
