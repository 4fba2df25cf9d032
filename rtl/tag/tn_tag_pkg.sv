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
    thread_t              thread;       // thread of the fill's request
    logic                 sib_evict;    // the fill may take the other thread's W way
    logic [SmbIdW-1:0]    smb;
    logic                 txn;
    logic                 parity_wait;  // a retry that waits for the repair of its set
    logic                 first;        // first cycle in M1
    logic                 aged;         // an install that waited seven cycles in an M0 pass
    thread_mask_t         sig_hit;
    thread_mask_t         marks;        // marks of the answer
    thread_mask_t         rs_bit;       // threads tracking at the MSHR's allocation
    thread_mask_t         vmarks;       // marks of the victim, from M2
    way_t                 way;
    logic                 install;
    logic                 upgrade;
    logic                 keep_sharer;
    logic                 declined;     // demand fill that met only the other thread's W ways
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

  // A pulse clears its thread from the tracking bits and victim marks that an op carries
  function automatic mop_t op_pulse(mop_t op, thread_mask_t pulse);
    mop_t next;
    next        = op;
    next.rs_bit = op.rs_bit & ~pulse;
    next.vmarks = op.vmarks & ~pulse;
    return next;
  endfunction

  // A line as every reader sees it in the cycle of registered commit or abort pulses. Each
  // thread's pulse acts on its own R bit, and on W only where that thread owns the line.
  function automatic line_state_t eff_view(line_state_t st, thread_mask_t commit,
                                           thread_mask_t abort);
    line_state_t view;
    logic        own_commit;
    logic        own_abort;
    own_commit = commit[st.owner];
    own_abort  = abort[st.owner];
    view       = st;
    if (st.w && own_abort) begin
      view = '{mesi: MESI_I, default: '0};
    end else if (st.w && own_commit) begin
      view.mesi = MESI_M;
      view.w    = 1'b0;
    end
    view.r = view.r & ~(commit | abort);
    return view;
  endfunction

  // A W line that also carries the other thread's R bit breaks the isolation of the threads
  /* verilator lint_off UNUSEDSIGNAL */  // P and poison play no part
  function automatic logic sibling_read(line_state_t st);
    return st.mesi != MESI_I && st.w && st.r[~st.owner];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read-set and write-set bits of a line that a pipe is reading
  typedef struct packed {
    logic         valid;
    set_t         set;
    way_t         way;
    thread_mask_t r;
    logic         w;
    thread_t      owner;
  } rw_track_t;

endpackage
