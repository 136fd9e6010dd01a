// Functional coverage of delivery, redirects and faults
class cu_coverage;

  uop_class_e uclass;
  bit rvc;
  bit cracked_half;
  int lanes;
  bit ready;
  redirect_cause_e cause;
  br_type_e br_type;
  bit taken;
  fault_e fault;
  bit fault_second;
  int ras_depth;

  covergroup uop_cg;
    coverpoint uclass {
      bins alu = {UcAlu};
      bins branch = {UcBranch};
      bins jal = {UcJal};
      bins jalr = {UcJalr};
      bins load = {UcLoad};
      bins store = {UcStore};
      bins amo = {UcAmo};
      bins mul = {UcMul};
      bins div = {UcDiv};
      bins fpu = {UcFpu};
      bins fload = {UcFload};
      bins fstore = {UcFstore};
      bins csr = {UcCsr};
      bins fence = {UcFence};
      bins fence_i = {UcFenceI};
      bins system = {UcSystem};
    }
    coverpoint rvc;
    coverpoint cracked_half;
  endgroup

  covergroup deliver_cg;
    coverpoint lanes {bins none = {0}; bins some[] = {[1 : 7]}; bins all = {8};}
    coverpoint ready;
    lanes_x_ready: cross lanes, ready;
  endgroup

  covergroup redirect_cg;
    coverpoint cause {
      bins mispredict = {CauseMispredict};
      bins exception = {CauseException};
      bins trap_return = {CauseTrapReturn};
      bins fence_i = {CauseFenceI};
      bins sfence = {CauseSfenceVma};
      bins csr = {CauseCsrWrite};
    }
    coverpoint br_type;
    coverpoint taken;
    type_x_taken: cross br_type, taken{
      ignore_bins call_not_taken = binsof (br_type) intersect {BrCall, BrIndCall, BrRet, BrJump,
                                                               BrInd} && binsof (taken) intersect {
        0
      };
      ignore_bins none_taken = binsof (br_type) intersect {BrNone} && binsof (taken) intersect {1};
    }
  endgroup

  covergroup fault_cg;
    coverpoint fault {bins page = {FaultPage}; bins access = {FaultAccess};}
    coverpoint fault_second;
  endgroup

  covergroup ras_cg;
    coverpoint ras_depth {bins empty = {0}; bins mid = {[1 : 31]}; bins full = {32};}
  endgroup

  function new();
    uop_cg = new();
    deliver_cg = new();
    redirect_cg = new();
    fault_cg = new();
    ras_cg = new();
  endfunction

  function void sample_uop(uop_t u);
    uclass = u.uclass;
    rvc = u.rvc;
    cracked_half = u.crack_idx;
    uop_cg.sample();
  endfunction

  function void sample_deliver(int count, bit backend_ready);
    lanes = count;
    ready = backend_ready;
    deliver_cg.sample();
  endfunction

  function void sample_redirect(redirect_t rd);
    cause   = rd.cause;
    br_type = rd.br_type;
    taken   = rd.taken;
    redirect_cg.sample();
  endfunction

  function void sample_fault(uop_t u);
    fault = u.fault;
    fault_second = u.fault_second;
    fault_cg.sample();
  endfunction

  function void sample_ras(int depth);
    ras_depth = depth;
    ras_cg.sample();
  endfunction

  function void report();
    $display(
        "coverage: micro-op %0.1f%% delivery %0.1f%% redirect %0.1f%% fault %0.1f%% return stack %0.1f%%",
        uop_cg.get_inst_coverage(), deliver_cg.get_inst_coverage(),
        redirect_cg.get_inst_coverage(), fault_cg.get_inst_coverage(), ras_cg.get_inst_coverage());
  endfunction

endclass
