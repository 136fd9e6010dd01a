// Program image, byte addressed by link (virtual) address
class cu_mem_image;

  bit [7:0] bytes[longint unsigned];
  longint unsigned low_addr;
  longint unsigned high_addr;

  // instruction reads of page alias_from show page alias_to
  bit alias_valid;
  longint unsigned alias_from;
  longint unsigned alias_to;

  function new();
    low_addr  = '1;
    high_addr = 0;
    alias_valid = 0;
  endfunction

  static function int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // objcopy -O verilog: "@address" lines followed by lines of hex bytes
  function bit load(string path);
    int fd;
    string line;
    longint unsigned addr;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    addr = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int i;
      longint unsigned value;
      int digits;
      bit is_addr;
      i = 0;
      while (i < line.len()) begin
        while (i < line.len() && (line[i] == " " || line[i] == "\n" || line[i] == "\r")) i++;
        if (i >= line.len()) break;
        is_addr = line[i] == "@";
        if (is_addr) i++;
        value  = 0;
        digits = 0;
        while (i < line.len() && hex_digit(
            line[i]
        ) >= 0) begin
          value = (value << 4) | longint'(hex_digit(line[i]));
          digits++;
          i++;
        end
        if (digits == 0) begin
          $fclose(fd);
          return 0;
        end
        if (is_addr) begin
          addr = value;
        end else begin
          bytes[addr] = value[7:0];
          if (addr < low_addr) low_addr = addr;
          if (addr > high_addr) high_addr = addr;
          addr++;
        end
      end
    end
    $fclose(fd);
    return bytes.num() > 0;
  endfunction

  function bit [7:0] read8(longint unsigned addr);
    return bytes.exists(addr) ? bytes[addr] : 8'h00;
  endfunction

  function logic [15:0] read16(longint unsigned addr);
    if (alias_valid && (addr >> 12) == alias_from) addr = (alias_to << 12) | (addr & 64'hFFF);
    return {read8(addr + 1), read8(addr)};
  endfunction

  function bit holds(longint unsigned addr);
    return bytes.exists(addr);
  endfunction

endclass
