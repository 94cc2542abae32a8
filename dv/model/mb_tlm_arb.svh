// ARBITER OUTCOMES
typedef enum int {
  ARB_GRANTED,
  ARB_REFUSED,
  ARB_IGNORED
} arb_outcome_t;

localparam logic [7:0] ARB_SELFCHK_ITEM = 8'h0F;  // BUSY item of a refused self-check

// Owners, grants and refusals of the run arbiter in mb_seq.
class mb_tlm_arb;
  int         build;
  bit         post_active;
  bit         sched_en;
  logic [1:0] owner[NSTG];
  bit         owner_jtag[NSTG];  // port of each software owner
  bit         latest_jtag;  // STATUS.SW_PORT

  function new(int build_sel = 0);
    build = build_sel;
    reset();
  endfunction

  function void reset();
    post_active = 1'b0;
    sched_en = 1'b0;
    foreach (owner[e]) begin
      owner[e] = MB_OWN_NONE;
      owner_jtag[e] = 1'b0;
    end
    latest_jtag = 1'b0;
  endfunction

  // other_port(jtag): a software run or self-check of the other port is active
  function bit other_port(bit jtag);
    foreach (owner[e]) if (owner[e] == MB_OWN_SW && owner_jtag[e] != jtag) return 1'b1;
    return 1'b0;
  endfunction

  function bit free(int e);
    return owner[e] == MB_OWN_NONE;
  endfunction

  function bit all_free();
    foreach (owner[e]) if (owner[e] != MB_OWN_NONE) return 1'b0;
    return 1'b1;
  endfunction

  // key(target, jtag): outcome of a keyed start from APB or JTAG
  function arb_outcome_t key(logic [3:0] target, bit jtag = 1'b0);
    if (other_port(jtag)) return ARB_REFUSED;
    case (target)
      MB_TGT_POST: begin
        if (post_active || sched_en || !all_free()) return ARB_REFUSED;
        post_active = 1'b1;
        return ARB_GRANTED;
      end
      MB_TGT_LBIST: return software(MB_ENG_LBIST, 1'b1, jtag);
      MB_TGT_MBIST: return software(MB_ENG_MBIST, 1'b1, jtag);
      MB_TGT_REPLOAD: return software(MB_ENG_MBIST, 1'b1, jtag);
      MB_TGT_IMG: return software(MB_ENG_CRC, 1'b0, jtag);
      MB_TGT_SCHED: begin
        if (build != 0) return ARB_IGNORED;
        sched_en = 1'b1;
        return ARB_GRANTED;
      end
      default: return ARB_IGNORED;
    endcase
  endfunction

  function arb_outcome_t software(int e, bit needs_sched_off, bit jtag = 1'b0);
    if (post_active || !free(e) || (needs_sched_off && sched_en)) return ARB_REFUSED;
    owner[e] = MB_OWN_SW;
    owner_jtag[e] = jtag;
    latest_jtag = jtag;
    return ARB_GRANTED;
  endfunction

  function arb_outcome_t selfcheck(bit jtag = 1'b0);
    if (other_port(jtag)) return ARB_REFUSED;
    return software(MB_ENG_LBIST, 1'b1, jtag);
  endfunction

  // slice(e): a slice starts only on a free engine, otherwise it waits
  function bit slice(int e);
    if (!sched_en || post_active || !free(e)) return 1'b0;
    owner[e] = MB_OWN_SLICE;
    return 1'b1;
  endfunction

  // Software runs end through their done, so a stop only disables the scheduler here.
  function void stop();
    sched_en = 1'b0;
  endfunction

  function void post_stage(int e);
    owner[e] = MB_OWN_POST;
  endfunction

  function void done(int e);
    owner[e] = MB_OWN_NONE;
  endfunction

  function void post_end();
    post_active = 1'b0;
    foreach (owner[e]) if (owner[e] == MB_OWN_POST) owner[e] = MB_OWN_NONE;
  endfunction

  // owner_word(): OWNER as read from mb_seq
  function logic [31:0] owner_word();
    logic [31:0] word;
    word = '0;
    foreach (owner[e]) word[2*e+:2] = owner[e];
    return word;
  endfunction
endclass
