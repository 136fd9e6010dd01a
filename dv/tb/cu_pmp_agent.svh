// PMP registers written by the back end, with an independent model of which
// fetches they deny
class cu_pmp_agent;

  localparam int LineShift = 6;
  // pmpaddr bits below the 64-byte grain
  localparam int GrainBits = LineShift - 2;

  cu_tb_cfg cfg;
  cu_rng rng;
  cu_csr_agent csr;

  // bytes as stored and as last written, which may differ (NA4, bits 6:5)
  logic [7:0] cfg_byte[PmpEntries];
  logic [7:0] cfg_sent[PmpEntries];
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
  // reads queued by the last read-back setup
  int readback_reads;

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
      cfg_sent[i] = '0;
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

  function logic [PmpAddrWidth-1:0] addr_view(int i);
    return cu_csr_agent::pmp_addr_view(addr[i], cfg_byte[i]);
  endfunction

  // A TOR bound drops bits 3:0 of the read value. They read as zeros unless
  // the entry below is NAPOT, and then that entry's own region holds the
  // bound's line and decides it first.
  function longint unsigned tor_bound(int i);
    if (i < 0) return 0;
    return (longint'(addr_view(i)) >> GrainBits) << (GrainBits + 2);
  endfunction

  // NA4 is never stored, and a NAPOT region is decoded from the read value,
  // so it spans at least a line
  function bit covers(int i, longint unsigned line);
    longint unsigned base;
    longint unsigned value;
    longint unsigned size;
    int ones;
    base = line << LineShift;
    case (mode_of(
        i
    ))
      int'(PmpTor): return base >= tor_bound(i - 1) && base < tor_bound(i);
      int'(PmpNapot): begin
        value = longint'(addr_view(i));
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
    for (int b = 0; b < PmpCfgPerReg; b++) value[b*8+:8] = cfg_sent[first+b];
    csr.write(first == 0 ? CsrPmpcfg0 : CsrPmpcfg2, value);
    writes++;
  endfunction

  function void set_cfg(int i, logic [7:0] value, bit send = 1);
    cfg_sent[i] = value;
    if (!locked(i)) cfg_byte[i] = cu_csr_agent::pmp_cfg_stored(value);
    if (send) write_cfg_reg(i < PmpCfgPerReg ? 0 : PmpCfgPerReg);
  endfunction

  // A locked entry's address is fixed, and so is the one below a locked TOR
  // entry. Bits 63:54 of the word are not stored.
  function void set_addr_word(int i, logic [Xlen-1:0] word);
    bit fixed;
    fixed = locked(i) || (i + 1 < PmpEntries && locked(i + 1) && mode_of(i + 1) == int'(PmpTor));
    if (!fixed) addr[i] = word[PmpAddrWidth-1:0];
    csr.write(CsrPmpaddrBase + 12'(i), word);
    writes++;
  endfunction

  function void set_addr(int i, logic [PmpAddrWidth-1:0] value);
    set_addr_word(i, Xlen'(value));
  endfunction

  function void read_addr(int i);
    csr.read(CsrPmpaddrBase + 12'(i));
    readback_reads++;
  endfunction

  function void read_all();
    csr.read(CsrPmpcfg0);
    csr.read(CsrPmpcfg2);
    readback_reads += 2;
    for (int i = 0; i < PmpEntries; i++) read_addr(i);
  endfunction

  static function logic [PmpAddrWidth-1:0] napot(longint unsigned base, longint unsigned size);
    return PmpAddrWidth'((base >> 2) | ((size >> 3) - 1));
  endfunction

  static function logic [7:0] entry_cfg(bit lock, pmp_mode_e mode, bit x);
    return {lock, 2'b00, 2'(mode), x, 1'b0, 1'b1};
  endfunction

  // A pmpaddr value in a region that the program never fetches from, with
  // the low four bits given
  static function logic [PmpAddrWidth-1:0] far_addr(longint unsigned offset, logic [3:0] low);
    localparam longint unsigned Far = 64'h0000_0040_0000_0000;
    return PmpAddrWidth'(((Far + offset) >> 2) & ~64'hF) | PmpAddrWidth'(low);
  endfunction

  // Entries over the lines of pmp.S, which starts at base. Line 5 holds the
  // second half of a straddling instruction and line 8 the exit.
  function void setup(longint unsigned base);
    setup_done = 1;
    readback_reads = 0;
    case (cfg.pmp_setup)
      // S or U mode, every mode once, no match past the program. Entry 1 is
      // written as NA4 and stays OFF, so entry 2 decides line 6.
      1: begin
        set_addr(0, napot(base + 'h140, 64));
        set_addr(1, PmpAddrWidth'((base + 'h188) >> 2));
        set_addr(2, PmpAddrWidth'((base + 'h214) >> 2));
        set_addr(3, napot(base, 512));
        set_cfg(0, entry_cfg(0, PmpNapot, 0), 0);
        set_cfg(1, entry_cfg(0, PmpNa4, 0), 0);
        set_cfg(2, entry_cfg(0, PmpTor, 0), 0);
        set_cfg(3, entry_cfg(0, PmpNapot, 1), 0);
        write_cfg_reg(0);
      end
      // M mode: an unlocked entry that denies is not checked and a locked one
      // is. Entry 1 is locked as an NA4 write, so OFF, and the locked TOR entry
      // 2 above it denies line 6. The write that follows would give entry 1 a
      // line with X or move the base of entry 2, and the locks must ignore it.
      2: begin
        set_addr(0, napot(base + 'h140, 64));
        set_addr(1, PmpAddrWidth'((base + 'h188) >> 2));
        set_addr(2, PmpAddrWidth'((base + 'h214) >> 2));
        set_cfg(0, entry_cfg(0, PmpNapot, 0), 0);
        set_cfg(1, entry_cfg(1, PmpNa4, 0), 0);
        set_cfg(2, entry_cfg(1, PmpTor, 0), 0);
        write_cfg_reg(0);
        set_cfg(1, entry_cfg(0, PmpNapot, 1));
        set_addr(1, PmpAddrWidth'((base + 'h1c8) >> 2));
      end
      3: setup_readback();
      default: ;
    endcase
  endfunction

  // Read-back of every mode in M mode, in a region away from the program. The
  // register agent checks each read against its own model.
  function void setup_readback();
    logic [3:0] low[7];
    low = '{4'b0000, 4'b1000, 4'b0001, 4'b1001, 4'b0011, 4'b1011, 4'b0111};

    // reset values, and no lock left from before a reset
    read_all();

    // OFF and TOR read bits 3:0 as zeros, and bits 63:54 are not stored
    set_addr_word(0, {10'h3FF, far_addr('h0, 4'hB)});
    read_addr(0);
    set_addr_word(1, {10'h2AA, far_addr('h1000, 4'hF)});
    set_cfg(1, entry_cfg(0, PmpTor, 0) | 8'h60);
    read_addr(1);
    read_addr(0);

    // NA4 is stored as OFF with the other fields kept
    set_addr(2, far_addr('h2000, 4'h7));
    set_cfg(2, entry_cfg(0, PmpNa4, 1) | 8'h62);
    read_all();

    // NAPOT with no, one, two and three trailing ones, bit 3 clear and set,
    // and six trailing ones in entry 10
    for (int k = 0; k < 7; k++) set_addr(3 + k, far_addr('h3000 + k * 'h1000, low[k]));
    set_addr(10, far_addr('hA000, 4'hF) | PmpAddrWidth'(8'h30));
    for (int k = 3; k <= 10; k++) set_cfg(k, entry_cfg(0, PmpNapot, k % 2), k == 7 || k == 10);
    read_all();

    // one stored address read through every mode, 1011 in its low bits
    set_cfg(8, entry_cfg(0, PmpTor, 1));
    read_addr(8);
    set_cfg(8, entry_cfg(0, PmpOff, 1));
    read_addr(8);
    set_cfg(8, entry_cfg(0, PmpNa4, 1));
    read_all();
    set_cfg(8, entry_cfg(0, PmpNapot, 1));
    read_addr(8);
    // and a new address written while NAPOT
    set_addr(8, far_addr('h8000, 4'b0101));
    read_addr(8);
    set_cfg(8, entry_cfg(0, PmpTor, 1));
    read_addr(8);

    // a locked NAPOT entry keeps its byte and address
    set_addr(11, far_addr('hB000, 4'hB));
    set_cfg(11, entry_cfg(1, PmpNapot, 0));
    read_addr(11);
    set_cfg(11, entry_cfg(0, PmpNa4, 1));
    set_addr(11, far_addr('hB800, 4'h0));
    read_all();

    // a locked TOR entry fixes the address below it, whose read value still
    // follows the mode of its own unlocked entry
    set_addr(12, far_addr('hC000, 4'hB));
    set_addr(13, far_addr('hD000, 4'h5));
    set_cfg(13, entry_cfg(1, PmpTor, 1));
    read_addr(12);
    set_addr(12, far_addr('hC800, 4'h4));
    set_cfg(12, entry_cfg(0, PmpNapot, 0));
    read_addr(12);
    set_cfg(12, entry_cfg(0, PmpTor, 0));
    read_addr(12);
    set_addr(13, far_addr('hE000, 4'h0));
    read_addr(13);

    // an NA4 write with L set leaves a locked OFF entry
    set_addr(14, far_addr('hE000, 4'hF));
    set_cfg(14, entry_cfg(1, PmpNa4, 1));
    set_addr(14, far_addr('hF000, 4'h3));
    set_cfg(14, entry_cfg(0, PmpNapot, 1));
    read_all();

    // all of memory, so that fetch in M mode still finds an entry
    set_addr_word(15, '1);
    set_cfg(15, entry_cfg(0, PmpNapot, 1));
    read_all();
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
      set_cfg(free, entry_cfg(0, PmpNapot, 1));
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
      set_cfg(i, entry_cfg(0, pmp_mode_e'(rng.range(0, 3)), rng.chance(70)) |
              8'(rng.range(0, 3) << 1));
    end
  endfunction

  function void report(longint unsigned denials_counted, bit counted, bit finished);
    if (!active()) return;
    $display("pmp: %0d register writes, %0d under traffic, %0d faults, %0d repairs, %0d reads",
             writes, random_writes, faults_seen, repairs, csr.pmp_reads);
    if (!setup_done) fail("the PMP entries were never set up");
    if (csr.pmp_reads < readback_reads)
      fail($sformatf("%0d PMP reads answered, %0d queued by the last setup", csr.pmp_reads,
                     readback_reads));
    if (!finished) return;
    if (!counted) fail("EvPmpDeny not read at the end");
    else if (denials_counted < longint'(faults_seen))
      fail($sformatf("EvPmpDeny %0d below the %0d denied fetches seen", denials_counted, faults_seen
           ));
  endfunction

endclass
