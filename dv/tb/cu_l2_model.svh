// L2 behind the AXI4 read port: random latency, out-of-order and interleaved
// beats, error lines and random line invalidations
class cu_l2_model;

  typedef struct {
    int id;
    longint unsigned line;
    longint ready_at;
    int beat;
    int err_beat;
    bit had_error;
    bit stale;
    // invalidated during this fill by the every-fill or ahead modes
    bit raced;
    longint inval_at;
  } request_t;

  virtual cu_tb_if vif;
  cu_tb_cfg cfg;
  cu_rng rng;
  cu_mem_image image;

  request_t requests[$];
  bit r_busy;
  int r_index;
  axi_r_t r_beat;

  bit inval_busy;
  longint unsigned inval_line;
  int inval_byte;

  // lines that answer with an error until cleared, and those cleared already
  bit error_lines[longint unsigned];
  bit cleared_lines[longint unsigned];
  // lines raced by an invalidation once, left alone until filled
  bit raced_lines[longint unsigned];
  // lines the unit should hold, for the hit-latency figure
  bit resident[longint unsigned];
  longint unsigned recent_lines[$];

  // translation of the image into physical space
  longint unsigned phys_offset;
  longint unsigned identity_line;
  bit identity_valid;

  // line of the next correct-path instruction, for the ahead mode
  longint unsigned demand_line;

  longint now;
  int errors;
  int requests_seen;
  int inval_count;
  int inval_racing;
  // requests whose fill went stale; each may be sent again without a new miss
  longint unsigned stale_marked;
  // last-beat time of recent lines: the cache holds a complete line in its MSHR
  // for a few cycles before the fill is written, and an invalidation then
  // still makes it stale
  longint completed_at[longint unsigned];
  localparam longint FillWindow = 32;

  // With reset_first_access the first request after reset answers in the
  // next cycle, the first in which an R beat is legal.
  bit first_beat_pending;
  longint first_beat_at;
  int first_beats_checked;

  function new(virtual cu_tb_if vif, cu_tb_cfg cfg, cu_mem_image image);
    this.vif = vif;
    this.cfg = cfg;
    this.image = image;
    rng = new(cfg.seed * 3 + 11);
    phys_offset = 0;
    identity_valid = 0;
    reset();
  endfunction

  function void reset();
    first_beat_pending = cfg.reset_first_access != 0;
    first_beat_at = -1;
    stale_marked = 0;
    completed_at.delete();
    requests.delete();
    r_busy = 0;
    inval_busy = 0;
    resident.delete();
    recent_lines.delete();
    raced_lines.delete();
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t l2: %s", $time, msg);
  endfunction

  // byte of the physical space
  function bit [7:0] read_phys(longint unsigned paddr);
    if (identity_valid && (paddr >> 6) == identity_line) return image.read8(paddr);
    if (paddr >= phys_offset) return image.read8(paddr - phys_offset);
    return 8'h00;
  endfunction

  function void add_error_line(longint unsigned vaddr);
    error_lines[(vaddr+phys_offset)>>6] = 1;
  endfunction

  function bit is_error_vaddr(longint unsigned vaddr);
    return error_lines.exists((vaddr + phys_offset) >> 6);
  endfunction

  // a response already on its way when the line was cleared may still fail
  function bit was_error_vaddr(longint unsigned vaddr);
    return cleared_lines.exists((vaddr + phys_offset) >> 6);
  endfunction

  function void clear_error_vaddr(longint unsigned vaddr);
    if (error_lines.exists((vaddr + phys_offset) >> 6)) cleared_lines[(vaddr+phys_offset)>>6] = 1;
    error_lines.delete((vaddr + phys_offset) >> 6);
  endfunction

  function bit resident_vaddr(longint unsigned vaddr);
    return resident.exists((vaddr + phys_offset) >> 6);
  endfunction

  function void fence_i();
    resident.delete();
    foreach (requests[i]) begin
      if (!requests[i].stale) stale_marked++;
      requests[i].stale = 1;
    end
    foreach (completed_at[line]) begin
      if (!line_busy(line) && now - completed_at[line] <= FillWindow) stale_marked++;
    end
  endfunction

  function bit id_busy(int id);
    foreach (requests[i]) if (requests[i].id == id) return 1;
    return 0;
  endfunction

  function bit line_busy(longint unsigned line);
    foreach (requests[i]) if (requests[i].line == line) return 1;
    return 0;
  endfunction

  function void drive();
    vif.arready = rng.chance(cfg.l2_ar_ready_pct);

    if (!r_busy && ((first_beat_pending && now == first_beat_at) || !rng.chance(cfg.l2_r_gap_pct)
        )) begin
      int eligible[$];
      foreach (requests[i]) begin
        if (requests[i].ready_at <= now) begin
          // a started burst finishes first unless beats interleave
          if (!cfg.l2_interleave && requests[i].beat != 0) begin
            eligible.delete();
            eligible.push_back(i);
            break;
          end
          eligible.push_back(i);
          if (!cfg.l2_ooo) break;
        end else if (!cfg.l2_ooo) begin
          break;
        end
      end
      if (eligible.size() > 0) begin
        request_t req;
        r_index = eligible[rng.range(0, eligible.size()-1)];
        req = requests[r_index];
        r_busy = 1;
        r_beat.id = req.id[AxiIdWidth-1:0];
        r_beat.last = req.beat == 1;
        r_beat.resp = req.err_beat == req.beat && error_lines.exists(req.line) ? 2'b10 :
            AxiRespOkay;
        if (r_beat.resp != AxiRespOkay) requests[r_index].had_error = 1;
        for (int b = 0; b < AxiDataWidth / 8; b++) begin
          r_beat.data[b*8+:8] = read_phys((req.line << 6) + longint'(req.beat * 32 + b));
        end
      end
    end
    vif.rvalid = r_busy;
    vif.r = r_beat;

    if (!inval_busy && (cfg.inval_every_fill != 0 || cfg.inval_ahead != 0)) pick_fill_race();
    if (!inval_busy && rng.chance(cfg.inval_pct)) begin
      // a pending request is raced once per fill, so that every line fills in the end
      int aim;
      aim = 0;
      if (cfg.inval_race_young > 0 && requests.size() > 0 && rng.chance(cfg.inval_race_young))
        aim = requests.size() - 1;
      if (requests.size() > 0 && rng.chance(
              cfg.inval_race_pct
          ) && !raced_lines.exists(
              requests[aim].line
          )) begin
        inval_line = requests[aim].line;
        raced_lines[inval_line] = 1;
        inval_racing++;
        inval_busy = 1;
      end else if (recent_lines.size() > 0) begin
        inval_line = recent_lines[rng.range(0, recent_lines.size()-1)];
        inval_busy = !line_busy(inval_line);
      end
      inval_byte = rng.range(0, 63);
    end
    vif.inval_valid = inval_busy;
    vif.inval_addr  = PaddrWidth'((inval_line << 6) | longint'(inval_byte));
  endfunction

  // Every pending request is invalidated once per fill at a random point
  // before its last beat, or only those well ahead of the demand, which in
  // straight code are prefetches.
  function void pick_fill_race();
    foreach (requests[i]) begin
      if (requests[i].raced || now < requests[i].inval_at) continue;
      if (cfg.inval_every_fill == 0 && requests[i].line < demand_line + longint'(cfg.inval_ahead))
        continue;
      requests[i].raced = 1;
      inval_line = requests[i].line;
      inval_byte = rng.range(0, 63);
      inval_racing++;
      inval_busy = 1;
      return;
    end
  endfunction

  // one line request per cycle at most, checked against the interface rules
  function void take_request(axi_ar_t ar);
    request_t req;
    if (ar.len != 8'd1) fail($sformatf("AR len %0d", ar.len));
    if (ar.size != AxiSize32B) fail($sformatf("AR size %0d", ar.size));
    if (ar.burst != AxiBurstIncr) fail($sformatf("AR burst %0d", ar.burst));
    if (ar.prot != AxiProtInsn) fail($sformatf("AR prot %0d", ar.prot));
    if (ar.addr[5:0] != 0) fail($sformatf("AR address %h not line aligned", ar.addr));
    if (requests.size() >= NumMshrs) fail("more than 16 requests outstanding");
    if (id_busy(ar.id)) fail($sformatf("AR id %0d already outstanding", ar.id));
    if (line_busy(ar.addr >> 6)) fail($sformatf("AR line %h already outstanding", ar.addr));
    req.id = ar.id;
    req.line = ar.addr >> 6;
    req.ready_at = now + rng.range(cfg.l2_lat_min, cfg.l2_lat_max);
    if (!cfg.l2_fixed && rng.chance(3)) req.ready_at += rng.range(50, 200);
    req.beat = 0;
    req.stale = 0;
    req.err_beat = rng.range(0, 1);
    req.had_error = 0;
    req.raced = 0;
    req.inval_at = now;
    if (first_beat_pending && first_beat_at < 0) begin
      req.ready_at  = now;
      first_beat_at = now + 1;
    end
    if (cfg.inval_every_fill != 0 || cfg.inval_ahead != 0)
      req.inval_at += longint'(rng.range(0, int'(req.ready_at - now)));
    requests.push_back(req);
    requests_seen++;
  endfunction

  function void sample ();
    if (first_beat_pending && now == first_beat_at) begin
      first_beat_pending = 0;
      if (!r_busy) fail("the first R beat after reset was not offered after its AR");
      else if (!vif.rready) fail("m_axi_rready_o low for the first R beat after reset");
      else first_beats_checked++;
    end
    if (vif.arvalid && vif.arready) take_request(vif.ar);

    if (r_busy && vif.rready) begin
      r_busy = 0;
      if (requests[r_index].beat == 1) begin
        if (!requests[r_index].had_error && !requests[r_index].stale) begin
          raced_lines.delete(requests[r_index].line);
          resident[requests[r_index].line] = 1;
          recent_lines.push_back(requests[r_index].line);
          if (recent_lines.size() > 64) void'(recent_lines.pop_front());
        end
        completed_at[requests[r_index].line] = now;
        requests.delete(r_index);
      end else begin
        requests[r_index].beat = 1;
      end
    end

    if (inval_busy && vif.inval_ready) begin
      inval_busy = 0;
      inval_count++;
      resident.delete(inval_line);
      foreach (requests[i]) begin
        if (requests[i].line == inval_line && !requests[i].stale) begin
          requests[i].stale = 1;
          stale_marked++;
        end
      end
      if (!line_busy(
              inval_line
          ) && completed_at.exists(
              inval_line
          ) && now - completed_at[inval_line] <= FillWindow) begin
        stale_marked++;
      end
    end
  endfunction

endclass
