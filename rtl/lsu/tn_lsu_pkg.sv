// Types shared by the load pipes, the load tracking table and the store merge buffer.
package tn_lsu_pkg;
  import tn_pkg::*;

  localparam int unsigned RowTagW = PaW - 5;  // 32-byte row address, addr[47:5]
  localparam int unsigned ByteOffW = 5;

  // LOAD TRACKING TABLE
  typedef enum logic [2:0] {
    LTT_FREE      = 3'd0,
    LTT_WAIT_MSHR = 3'd1,
    LTT_WAIT_SLOT = 3'd2,
    LTT_READY     = 3'd3,  // replay pending
    LTT_ISSUED    = 3'd4,  // replay in a load pipe
    LTT_EXEC      = 3'd5,
    LTT_NOTICED   = 3'd6,
    LTT_WAIT_UNC  = 3'd7   // uncached load behind older uncached stores, token in wait_id
  } ltt_state_e;

  typedef struct packed {
    ltt_state_e         state;
    thread_t            thread;
    logic [PaW-1:0]     addr;
    size_e              size;
    logic               txn;         // requested flag
    logic               susp;
    logic               nonspec;
    logic               uncached;
    logic               exec_txn;    // executed as a transactional load
    logic               line_valid;  // executed on a line held in the cache
    way_t               way;
    logic [MshrIdW-1:0] wait_id;     // MSHR, or fill buffer slot in the low bits
    logic               holds_slot;  // replay holds back its slot's done pulse
    logic               wait_ack;    // its line left unread: waits for the slot to be freed
    logic               declined;    // its fill was declined: answer REPLAY at the replay
    logic               port;        // a waiting load answers on the port that took it
    thread_mask_t       w_line;      // the line is W of these threads
  } ltt_entry_t;

  typedef struct packed {
    logic             valid;
    logic [LqIdW-1:0] lq_id;
    thread_t          thread;
    logic [PaW-1:0]   addr;
    size_e            size;
    logic             txn;
    logic             susp;
    logic             nonspec;
    logic             exec_txn;  // judgement of the first issue, kept for every replay
    logic             uncached;
    logic [FbIdW-1:0] slot;
    logic             holds_slot;
    logic             declined;
    logic             unsent;  // uncached load still to be sent to the L2
  } ltt_replay_t;

  typedef enum logic [2:0] {
    LWR_EXEC      = 3'd0,  // answered HIT on a line in the cache
    LWR_DONE      = 3'd1,  // answered without a line (error, uncached data)
    LWR_WAIT_MSHR = 3'd2,
    LWR_WAIT_SLOT = 3'd3,
    LWR_RETRY     = 3'd4,  // table replay that must run again
    LWR_KEEP      = 3'd5,  // core load told to replay
    LWR_FREE      = 3'd6,  // table replay told to replay, no longer tracked
    LWR_WAIT_UNC  = 3'd7   // uncached load waiting for its order token
  } ltt_wr_e;

  typedef struct packed {
    logic               valid;
    logic               replay;    // issued by the table
    ltt_wr_e            kind;
    logic [LqIdW-1:0]   lq_id;
    thread_t            thread;
    logic [PaW-1:0]     addr;
    size_e              size;
    logic               txn;
    logic               susp;
    logic               nonspec;
    logic               uncached;
    logic               exec_txn;
    way_t               way;
    logic               noticed;
    logic [MshrIdW-1:0] wait_id;
    logic               missed;    // table replay found its line absent
    thread_mask_t       w_line;
  } ltt_wr_t;

  // A transactional drain that wrote its line in the cycle before
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    thread_t    thread;
  } drain_wr_t;

  // STORE MERGE BUFFER
  typedef enum logic [2:0] {
    SMB_PROBE     = 3'd0,  // ownership probe to send
    SMB_PROBING   = 3'd1,
    SMB_WAIT_MSHR = 3'd2,
    SMB_WAIT_SLOT = 3'd3,
    SMB_OWNED     = 3'd4,  // may drain (uncached: may be sent)
    SMB_DRAINING  = 3'd5,
    SMB_UNC_SENT  = 3'd6,
    SMB_SHARE     = 3'd7   // waits for the probe of an older entry on its line (wait_id)
  } smb_state_e;

  typedef struct packed {
    logic                 valid;
    logic                 dead;      // transactional entry dropped by an abort
    smb_state_e           state;
    thread_t              thread;
    logic [RowTagW-1:0]   row;
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] mask;
    logic                 txn;
    logic                 susp;
    logic                 uncached;
    logic [MshrIdW-1:0]   wait_id;
  } smb_entry_t;

  typedef struct packed {
    logic                 valid;
    thread_t              thread;
    logic [RowTagW-1:0]   row;
    logic [BeatBytes-1:0] bytes;
    logic                 uncached;
  } smb_lookup_t;

  typedef struct packed {
    logic              overlap;  // an entry of the load's thread holds bytes of the load
    logic              forward;  // exactly one such entry overlaps and it covers the load
    logic              txn_overlap;  // a live transactional entry of that thread holds some
    logic              oldest_covers;  // the oldest such entry covers the load
    logic [SmbIdW-1:0] idx;            // the oldest such entry
  } smb_match_t;

  // LOAD PIPE
  typedef enum logic [2:0] {
    PATH_ERROR   = 3'd0,
    PATH_REPLAY  = 3'd1,
    PATH_READ    = 3'd2,  // word from the data array
    PATH_FORWARD = 3'd3,  // word from the store merge buffer
    PATH_BUFFER  = 3'd4,  // uncached word from the fill buffer
    PATH_MISS    = 3'd5
  } path_e;

  function automatic logic misaligned(logic [2:0] offset, size_e size);
    unique case (size)
      SIZE_1:  return 1'b0;
      SIZE_2:  return offset[0];
      SIZE_4:  return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

  function automatic logic [BeatBytes-1:0] row_bytes(logic [ByteOffW-1:0] offset, size_e size);
    logic [BeatBytes-1:0] base;
    unique case (size)
      SIZE_1:  base = BeatBytes'(8'h01);
      SIZE_2:  base = BeatBytes'(8'h03);
      SIZE_4:  base = BeatBytes'(8'h0f);
      default: base = BeatBytes'(8'hff);
    endcase
    return base << offset;
  endfunction

  // Shift the addressed bytes to bit 0 and clear the rest
  function automatic logic [WordW-1:0] align_word(logic [WordW-1:0] word, logic [2:0] offset,
                                                  size_e size);
    logic [WordW-1:0] shifted;
    shifted = word >> {offset, 3'b000};
    unique case (size)
      SIZE_1:  return {56'd0, shifted[7:0]};
      SIZE_2:  return {48'd0, shifted[15:0]};
      SIZE_4:  return {32'd0, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

endpackage
