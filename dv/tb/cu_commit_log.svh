// Committed PC sequence of the reference run, one hex PC a line
class cu_commit_log;

  longint unsigned pcs[$];

  function bit load(string path);
    int fd;
    longint unsigned pc;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    pcs.delete();
    while ($fscanf(fd, "%h", pc) == 1) pcs.push_back(pc);
    $fclose(fd);
    return pcs.size() > 0;
  endfunction

  function int size();
    return pcs.size();
  endfunction

  function longint unsigned at(int pos);
    return pcs[pos];
  endfunction

endclass
