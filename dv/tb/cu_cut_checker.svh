// Where each delivered block ends, against the reference model's prediction check
class cu_cut_checker;

  typedef cu_ref_model::block_check_t block_check_t;
  typedef cu_ref_model::cut_kind_e cut_kind_e;

  typedef struct {
    bit valid;
    ftq_ptr_t ftq;
    // no further check of this block: no record, a fault or a redirect
    bit skip;
    block_check_t model;
    int insn;
    int uops;
    bit from_uc;
    bit ended;
    longint unsigned start;
  } block_t;

  // knobs
  bit enabled;
  int expect_kind[cu_ref_model::CutTarget + 1];
  int expect_real;

  int errors;
  longint now;
  int last_pos;
  bit reported;

  block_t block;
  // the previous block was cut with an early redirect that the next block must follow
  bit follow_valid;
  longint unsigned follow_pc;
  string follow_text;

  int checked;
  int checked_fast;
  int cut_fast[cu_ref_model::CutTarget + 1];
  int cut_slow[cu_ref_model::CutTarget + 1];
  int real_fast;
  int followed;
  int direct_redirects;

  function new();
    string names[cu_ref_model::CutTarget + 1];
    names = '{
        "",
        "fast_false_slot",
        "fast_mid_insn",
        "fast_type",
        "fast_jal",
        "fast_cj",
        "fast_target"
    };
    enabled = $test$plusargs("cut_check");
    foreach (expect_kind[k]) begin
      expect_kind[k] = 0;
      if (k > 0) expect_kind[k] = cu_fast_monitor::get({"expect_", names[k]}, 0);
      if (expect_kind[k] > 0) enabled = 1;
    end
    expect_real = cu_fast_monitor::get("expect_fast_real", 0);
    if (expect_real > 0) enabled = 1;
    errors = 0;
    last_pos = 0;
    reported = 0;
    block.valid = 0;
    follow_valid = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR cut: cycle %0d: %s", now, msg);
  endfunction

  static function string kind_text(cut_kind_e k);
    case (k)
      cu_ref_model::CutFalseSlot: return "false slot";
      cu_ref_model::CutMidInsn: return "slot inside an instruction";
      cu_ref_model::CutType: return "slot of another type";
      cu_ref_model::CutJal: return "unpredicted jal";
      cu_ref_model::CutCj: return "unpredicted c.j";
      cu_ref_model::CutTarget: return "wrong target";
      default: return "no cut";
    endcase
  endfunction

  // a block delivered to its last instruction is counted by path and kind
  function void finish_block();
    block.ended = 1;
    checked++;
    if (block.uops != block.model.count)
      fail($sformatf(
           "block at %h: %0d micro-ops, the model gives %0d",
           block.start,
           block.uops,
           block.model.count
           ));
    if (block.from_uc) begin
      checked_fast++;
      cut_fast[block.model.kind]++;
      if (block.model.kind == cu_ref_model::CutNone && block.model.taken_end) real_fast++;
    end else begin
      cut_slow[block.model.kind]++;
    end
    if (block.model.kind != cu_ref_model::CutNone) begin
      follow_valid = 1;
      follow_pc = block.model.redirect_pc;
      follow_text = $sformatf("block at %h cut by a %s", block.start, kind_text(block.model.kind));
    end
  endfunction

  function void open_block(uop_t u, cu_backend backend);
    int key;
    block.valid = 1;
    block.ftq = u.ftq;
    block.skip = 0;
    block.insn = 0;
    block.uops = 0;
    block.from_uc = 1;
    block.ended = 0;
    key = backend.trace.key(u.ftq);
    if (!backend.trace.have[key] || u.uclass == UcFault) begin
      block.skip = 1;
      return;
    end
    block.start = longint'(backend.trace.records[key].start);
    if (u.offset > 1) begin
      fail($sformatf(
           "block at %h starts delivery at offset %0d: %s",
           block.start,
           u.offset,
           cu_backend::uop_text(
               u
           )
           ));
      block.skip = 1;
      return;
    end
    block.model = backend.model.check_block(backend.trace.records[key], int'(u.offset));
  endfunction

  function void take(uop_t u, cu_backend backend);
    int i;
    if (!block.valid || u.ftq != block.ftq) begin
      if (follow_valid && longint'(u.pc[47:0]) != follow_pc)
        fail($sformatf(
             "%s goes on at %h, the model redirects to %h: %s",
             follow_text,
             u.pc,
             follow_pc,
             cu_backend::uop_text(
                 u
             )
             ));
      else if (follow_valid) followed++;
      follow_valid = 0;
      open_block(u, backend);
    end
    if (block.skip) return;
    if (u.uclass == UcFault) begin
      block.skip = 1;
      return;
    end
    block.uops++;
    block.from_uc &= u.from_uc;
    i = block.insn;
    if (block.ended || i >= block.model.insns) begin
      fail($sformatf(
           "block at %h: micro-op past its %s after %0d instructions: %s",
           block.start,
           kind_text(
               block.model.kind
           ),
           block.model.insns,
           cu_backend::uop_text(
               u
           )
           ));
      block.skip = 1;
      return;
    end
    if (int'(u.offset) != block.model.offset[i]) begin
      fail($sformatf(
           "block at %h: offset %0d where the model has offset %0d: %s",
           block.start,
           u.offset,
           block.model.offset[i],
           cu_backend::uop_text(
               u
           )
           ));
      block.skip = 1;
      return;
    end
    if (!u.crack_last) return;
    if (u.pred_taken != block.model.pred_taken[i] || u.block_end != (i == block.model.insns - 1))
      fail($sformatf(
           "block at %h (%s): pred_taken %0d block_end %0d, the model gives %0d %0d: %s",
           block.start,
           kind_text(
               block.model.kind
           ),
           u.pred_taken,
           u.block_end,
           block.model.pred_taken[i],
           i == block.model.insns - 1,
           cu_backend::uop_text(
               u
           )
           ));
    block.insn++;
    if (u.block_end) finish_block();
  endfunction

  // The front end resolves every direct jump, and the target of every direct
  // branch that it predicts taken, so none of these may reach the back end.
  function void check_redirect(redirect_t rd, cu_backend backend);
    if (rd.cause != CauseMispredict) return;
    if (rd.br_type == BrJump || rd.br_type == BrCall) begin
      direct_redirects++;
      fail($sformatf(
           "back-end redirect at a direct jump, block %0d.%0d offset %0d to %h",
           rd.ptr.wrap,
           rd.ptr.idx,
           rd.offset,
           rd.target
           ));
    end else if (rd.br_type == BrCond && rd.taken && backend.last.pred_taken &&
                 backend.last.ftq == rd.ptr && backend.last.offset == rd.offset) begin
      direct_redirects++;
      fail($sformatf(
           "back-end redirect at a branch predicted taken to another target, block %0d.%0d offset %0d to %h",
           rd.ptr.wrap,
           rd.ptr.idx,
           rd.offset,
           rd.target
           ));
    end
  endfunction

  function void report();
    string names[cu_ref_model::CutTarget + 1];
    names = '{"", "false slot", "mid-instruction", "type", "jal", "c.j", "target"};
    $display(
        "cut check: %0d blocks checked, %0d from the micro-op cache, %0d early redirects followed",
        checked, checked_fast, followed);
    $display(
        "cut check: fast cuts by false slot %0d, mid-instruction %0d, type %0d, jal %0d, c.j %0d, target %0d, fast blocks ending at a taken slot %0d",
        cut_fast[cu_ref_model::CutFalseSlot], cut_fast[cu_ref_model::CutMidInsn],
        cut_fast[cu_ref_model::CutType], cut_fast[cu_ref_model::CutJal],
        cut_fast[cu_ref_model::CutCj], cut_fast[cu_ref_model::CutTarget], real_fast);
    $display(
        "cut check: slow cuts by false slot %0d, mid-instruction %0d, type %0d, jal %0d, c.j %0d, target %0d",
        cut_slow[cu_ref_model::CutFalseSlot], cut_slow[cu_ref_model::CutMidInsn],
        cut_slow[cu_ref_model::CutType], cut_slow[cu_ref_model::CutJal],
        cut_slow[cu_ref_model::CutCj], cut_slow[cu_ref_model::CutTarget]);
    if (checked == 0) fail("no block checked");
    for (int k = 1; k <= cu_ref_model::CutTarget; k++) begin
      if (cut_fast[k] < expect_kind[k])
        fail($sformatf(
             "fast blocks cut by %s: %0d, expected at least %0d",
             names[k],
             cut_fast[k],
             expect_kind[k]
             ));
    end
    if (real_fast < expect_real)
      fail($sformatf(
           "fast blocks ending at a taken slot: %0d, expected at least %0d", real_fast, expect_real
           ));
  endfunction

  // per cycle, after the back end has taken the lanes
  function void sample (virtual cu_tb_if vif, cu_backend backend);
    if (!enabled) return;
    now = backend.now;
    // the back end starts the log again after a reset
    if (backend.pos < last_pos) begin
      block.valid  = 0;
      follow_valid = 0;
    end
    last_pos = backend.pos;
    if (vif.deliver_ready) begin
      for (int lane = 0; lane < DeliverWidth; lane++) begin
        if (!vif.deliver_valid[lane]) break;
        if (backend.lane_correct[lane]) take(vif.deliver_uop[lane], backend);
      end
    end
    if (vif.be_redirect_valid) begin
      check_redirect(vif.be_redirect, backend);
      // a block cut by the back end is not counted, and the next one follows the redirect
      if (block.valid && !block.ended) block.skip = 1;
      follow_valid = 0;
    end
    if (backend.done && !reported) begin
      reported = 1;
      report();
    end
  endfunction

endclass
