// Two address spaces at one virtual page. The program runs two pieces of code
// from two pages; the second is shown at the first one's virtual page under
// its own ASID, so the front end sees different code at one address.
class cu_addr_spaces;

  typedef enum int {
    SpaceNone = 0,
    SpaceFirst = 1,
    SpaceSecond = 2
  } space_e;

  cu_commit_log log;
  cu_mem_image image;
  cu_ptw_model ptw;

  bit active;
  longint unsigned shared_page;
  longint unsigned source_page;
  logic [AsidWidth-1:0] asid[3];
  space_e space_at[$];
  space_e current;
  int switches;

  function new(cu_tb_cfg cfg, cu_commit_log log, cu_mem_image image, cu_ptw_model ptw);
    longint unsigned page;
    this.log = log;
    this.image = image;
    this.ptw = ptw;
    active = 0;
    switches = 0;
    if (!$value$plusargs("alias_page=%h", shared_page)) return;
    if (!$value$plusargs("alias_source=%h", source_page)) $fatal(1, "+alias_page needs +alias_source");
    if (cfg.paging_mode == 0 || cfg.leaf_level != 0)
      $fatal(1, "+alias_page needs paging with 4 KiB leaves");
    active = 1;
    shared_page = shared_page >> 12;
    source_page = source_page >> 12;
    asid[SpaceFirst] = AsidWidth'(cfg.seed);
    asid[SpaceSecond] = AsidWidth'(cfg.seed + 1);

    // the log shows the second page's code at the shared page
    foreach (log.pcs[i]) begin
      page = log.pcs[i] >> 12;
      if (page == source_page) begin
        log.pcs[i] = (shared_page << 12) | (log.pcs[i] & 64'hFFF);
        space_at.push_back(SpaceSecond);
      end else begin
        space_at.push_back(page == shared_page ? SpaceFirst : SpaceNone);
      end
    end
    current = SpaceFirst;
    select(SpaceFirst);
  endfunction

  function void select(space_e s);
    current = s;
    image.alias_valid = s == SpaceSecond;
    image.alias_from = shared_page;
    image.alias_to = source_page;
    ptw.alias_valid = 1;
    ptw.alias_vpn = shared_page;
    ptw.alias_source = source_page;
    ptw.alias_asid = asid[SpaceSecond];
  endfunction

  // Switch after the instruction before the jump into the other space's code,
  // so the redirect lands on that jump.
  function bit due(int pos);
    if (!active || pos + 1 >= space_at.size()) return 0;
    return space_at[pos] == SpaceNone && space_at[pos+1] != SpaceNone &&
        space_at[pos+1] != current;
  endfunction

  function logic [AsidWidth-1:0] enter(int pos);
    switches++;
    select(space_at[pos+1]);
    return asid[current];
  endfunction

endclass
