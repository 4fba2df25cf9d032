// Operations of the M pipe and the line views shared by the tag pipes.
package tn_tag_pkg;
  import tn_pkg::*;

  typedef enum logic [1:0] {
    MOP_INST   = 2'd0,
    MOP_REPAIR = 2'd1,
    MOP_OWN    = 2'd2,
    MOP_PF     = 2'd3
  } mop_e;

  typedef struct packed {
    logic                 valid;
    mop_e                 kind;
    inst_kind_e           ikind;
    logic [FbIdW-1:0]     slot;
    logic [MshrIdW-1:0]   mshr;
    line_addr_t           line;
    mesi_e                grant;
    logic                 poison;
    logic                 prefetch;
    logic [SmbIdW-1:0]    smb;
    logic                 txn;
    logic                 parity_wait;  // a retry that waits for the repair of its set
    logic                 first;        // first cycle in M1
    logic                 aged;         // an install that waited seven cycles in an M0 pass
    logic                 sig_hit;
    way_t                 way;
    logic                 install;
    logic                 upgrade;
    logic                 keep_sharer;
    logic                 evict;
    logic                 dirty;
    logic                 token;
    line_state_t          vstate;
    tag_t                 vtag;
    logic [TagEntryW-1:0] entry;
    logic                 fix;
    logic                 lost;
  } mop_t;

  /* verilator lint_off UNUSEDSIGNAL */  // only the line of the op is used
  function automatic set_t op_set(mop_t op);
    return line_set(op.line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A line as every reader sees it in the cycle of a registered commit or abort pulse
  function automatic line_state_t eff_view(line_state_t st, logic commit, logic abort);
    line_state_t view;
    view = st;
    if (abort && st.w) begin
      view = '{mesi: MESI_I, default: '0};
    end else if (commit && st.w) begin
      view.mesi = MESI_M;
    end
    if (commit || abort) begin
      view.r = 1'b0;
      view.w = 1'b0;
    end
    return view;
  endfunction

  // Read-set and write-set bits of a line that a pipe is reading
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
    logic r;
    logic w;
  } rw_track_t;

endpackage
