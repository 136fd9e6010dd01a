// PMP registers written by the back end, with an independent model of which
// fetches they deny
class cu_pmp_agent;

  localparam int LineShift = 6;
  // pmpaddr bits below the 64-byte grain
  localparam int GrainBits = LineShift - 2;

  cu_tb_cfg cfg;
  cu_rng rng;
  cu_csr_agent csr;

  logic [7:0] cfg_byte[PmpEntries];
  logic [PmpAddrWidth-1:0] addr[PmpEntries];

  // lines that were denied once and have been allowed since
  bit repaired[longint unsigned];

  bit setup_done;
  priv_e priv;
  int errors;
  int writes;
  int repairs;
  int faults_seen;
  int random_writes;

  function new(cu_tb_cfg cfg, cu_csr_agent csr);
    this.cfg = cfg;
    this.csr = csr;
    rng = new(cfg.seed * 19 + 13);
    reset();
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %0t pmp: %s", $time, msg);
  endfunction

  function void reset();
    foreach (cfg_byte[i]) begin
      cfg_byte[i] = '0;
      addr[i] = '0;
    end
    repaired.delete();
    setup_done = 0;
    priv = PrivM;
  endfunction

  function bit active();
    return cfg.pmp_setup != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Matching, from the privileged architecture with a 64-byte grain
  // ---------------------------------------------------------------------------
  function bit locked(int i);
    return cfg_byte[i][7];
  endfunction

  function int mode_of(int i);
    return int'(cfg_byte[i][4:3]);
  endfunction

  // the address of a TOR bound, with the bits below the grain read as zero
  function longint unsigned tor_bound(int i);
    if (i < 0) return 0;
    return (longint'(addr[i]) >> GrainBits) << (GrainBits + 2);
  endfunction

  function bit covers(int i, longint unsigned line);
    longint unsigned base;
    longint unsigned value;
    longint unsigned size;
    int ones;
    base = line << LineShift;
    case (mode_of(
        i
    ))
      1: return base >= tor_bound(i - 1) && base < tor_bound(i);
      // four bytes, so the line that holds them
      2: return (longint'(addr[i]) >> GrainBits) == line;
      3: begin
        // the grain makes the low bits of a NAPOT address read as ones
        value = longint'(addr[i]) | ((64'd1 << (GrainBits - 1)) - 1);
        ones  = 0;
        while (ones < PmpAddrWidth && value[ones]) ones++;
        size = ones + 3 >= 63 ? 0 : 64'd1 << (ones + 3);
        if (size == 0) return 1;
        return (base & ~(size - 1)) == ((value << 2) & ~(size - 1));
      end
      default: return 0;
    endcase
  endfunction

  // lowest-numbered matching entry, or -1
  function int first_entry(longint unsigned line);
    for (int i = 0; i < PmpEntries; i++) if (covers(i, line)) return i;
    return -1;
  endfunction

  function bit denies_line(longint unsigned line);
    int i;
    i = first_entry(line);
    if (i < 0) return priv != PrivM;
    if (priv == PrivM && !locked(i)) return 0;
    return !cfg_byte[i][2];
  endfunction

  // Fetch addresses are physical only in Bare mode, where the PMP tests run.
  function bit denies(longint unsigned pc);
    if (!active()) return 0;
    return denies_line(pc >> LineShift);
  endfunction

  function bit was_denied(longint unsigned pc);
    return active() && repaired.exists(pc >> LineShift);
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes through the register port
  // ---------------------------------------------------------------------------
  function void write_cfg_reg(int first);
    logic [Xlen-1:0] value;
    for (int b = 0; b < PmpCfgPerReg; b++) value[b*8+:8] = cfg_byte[first+b];
    csr.write(first == 0 ? CsrPmpcfg0 : CsrPmpcfg2, value);
    writes++;
  endfunction

  function void set_cfg(int i, logic [7:0] value, bit send = 1);
    if (!locked(i)) cfg_byte[i] = value & 8'h9F;
    if (send) write_cfg_reg(i < PmpCfgPerReg ? 0 : PmpCfgPerReg);
  endfunction

  // a locked entry's address is fixed, and so is the one below a locked TOR entry
  function void set_addr(int i, logic [PmpAddrWidth-1:0] value);
    bit fixed;
    fixed = locked(i) || (i + 1 < PmpEntries && locked(i + 1) && mode_of(i + 1) == 1);
    if (!fixed) addr[i] = value;
    csr.write(CsrPmpaddrBase + 12'(i), Xlen'(value));
    writes++;
  endfunction

  static function logic [PmpAddrWidth-1:0] napot(longint unsigned base, longint unsigned size);
    return PmpAddrWidth'((base >> 2) | ((size >> 3) - 1));
  endfunction

  static function logic [7:0] entry_cfg(bit lock, int mode, bit x);
    return {lock, 2'b00, 2'(mode), x, 1'b0, 1'b1};
  endfunction

  // Entries over the lines of pmp.S, which starts at base. Line 5 holds the
  // second half of a straddling instruction and line 8 the exit.
  function void setup(longint unsigned base);
    setup_done = 1;
    case (cfg.pmp_setup)
      // S or U mode, every mode once, no match past the program
      1: begin
        set_addr(0, napot(base + 'h140, 64));
        set_addr(1, PmpAddrWidth'((base + 'h188) >> 2));
        set_addr(2, PmpAddrWidth'((base + 'h214) >> 2));
        set_addr(3, napot(base, 512));
        cfg_byte[0] = entry_cfg(0, 3, 0);
        cfg_byte[1] = entry_cfg(0, 2, 0);
        cfg_byte[2] = entry_cfg(0, 1, 0);
        cfg_byte[3] = entry_cfg(0, 3, 1);
        write_cfg_reg(0);
      end
      // M mode: an unlocked entry that denies is not checked, a locked one is,
      // and a write to a locked entry is ignored
      2: begin
        set_addr(0, napot(base + 'h140, 64));
        set_addr(1, PmpAddrWidth'((base + 'h188) >> 2));
        set_addr(2, PmpAddrWidth'((base + 'h214) >> 2));
        cfg_byte[0] = entry_cfg(0, 3, 0);
        cfg_byte[1] = entry_cfg(1, 2, 0);
        cfg_byte[2] = entry_cfg(1, 1, 1);
        write_cfg_reg(0);
        set_cfg(1, entry_cfg(0, 2, 1));
        set_addr(1, PmpAddrWidth'((base + 'h1c8) >> 2));
      end
      default: ;
    endcase
  endfunction

  // After a fault the handler lets the line execute: the entry that denies
  // it gains X, or a new entry covers a line that matched none.
  function bit repair(longint unsigned pc);
    int i;
    longint unsigned line;
    line = pc >> LineShift;
    i = first_entry(line);
    if (i >= 0 && locked(i)) return 0;
    if (i >= 0) begin
      set_cfg(i, cfg_byte[i] | 8'h04);
    end else begin
      int free;
      free = PmpEntries - 1;
      for (int k = PmpEntries - 1; k >= 0; k--) if (mode_of(k) == 0 && !locked(k)) free = k;
      set_addr(free, napot(line << LineShift, 64));
      set_cfg(free, entry_cfg(0, 3, 1));
    end
    repaired[line] = 1;
    repairs++;
    if (denies_line(line)) fail($sformatf("repair left line %h denied", line << LineShift));
    return 1;
  endfunction

  // A write under traffic to one of entries 8 to 14, which may deny lines of
  // the program; the fault that follows is repaired like the others.
  function void random_write(longint unsigned base);
    int i;
    i = rng.range(8, 14);
    random_writes++;
    // take execute away from the entry over most of the program now and then
    if (rng.chance(15) && !locked(3)) begin
      set_cfg(3, cfg_byte[3] & ~8'h04);
      return;
    end
    if (rng.chance(50)) begin
      longint unsigned place;
      place = rng.chance(50) ? base + longint'(rng.range(0, 1023)) :
          longint'(rng.next() & 64'hFFFF_FFFF_FFC0);
      set_addr(i, rng.chance(50) ? napot(place & ~64'h3F, 64 << rng.range(0, 4)
               ) : PmpAddrWidth'(place >> 2));
    end else begin
      set_cfg(i, entry_cfg(0, rng.range(0, 3), rng.chance(70)) | 8'(rng.range(0, 3) << 1));
    end
  endfunction

  function void report(longint unsigned denials_counted, bit counted, bit finished);
    if (!active()) return;
    $display("pmp: %0d register writes, %0d under traffic, %0d faults, %0d repairs", writes,
             random_writes, faults_seen, repairs);
    if (!setup_done) fail("the PMP entries were never set up");
    if (!finished) return;
    if (!counted) fail("EvPmpDeny not read at the end");
    else if (denials_counted < longint'(faults_seen))
      fail($sformatf("EvPmpDeny %0d below the %0d denied fetches seen", denials_counted, faults_seen
           ));
  endfunction

endclass
