// Sparse byte image of main memory, shared by the L2, walker and core models.
package bv_mem_pkg;

  // Spike's default memory: 2 GiB at 0x8000_0000
  longint unsigned mem_base = 64'h8000_0000;
  longint unsigned mem_bytes = 64'h8000_0000;

  // further windows, such as memory above 2^38 for M-mode tests
  longint unsigned mem_extra_base[$];
  longint unsigned mem_extra_bytes[$];

  // Bytes never written read as zero, as in Spike.
  bit [7:0] mem_image[longint unsigned];

  // RANGE
  function automatic void mem_set_range(longint unsigned base, longint unsigned bytes);
    mem_base  = base;
    mem_bytes = bytes;
  endfunction

  function automatic void mem_add_range(longint unsigned base, longint unsigned bytes);
    mem_extra_base.push_back(base);
    mem_extra_bytes.push_back(bytes);
  endfunction

  function automatic bit mem_in_window(longint unsigned addr, longint unsigned bytes,
                                       longint unsigned base, longint unsigned size);
    return addr >= base && bytes <= size && addr - base <= size - bytes;
  endfunction

  function automatic bit mem_in_range(longint unsigned addr, longint unsigned bytes);
    if (mem_in_window(addr, bytes, mem_base, mem_bytes)) return 1'b1;
    foreach (mem_extra_base[i])
      if (mem_in_window(addr, bytes, mem_extra_base[i], mem_extra_bytes[i])) return 1'b1;
    return 1'b0;
  endfunction

  // BYTE ACCESS
  function automatic bit [7:0] mem_read_byte(longint unsigned addr);
    if (mem_image.exists(addr)) return mem_image[addr];
    return 8'h00;
  endfunction

  function automatic void mem_write_byte(longint unsigned addr, bit [7:0] data);
    mem_image[addr] = data;
  endfunction

  function automatic bit [63:0] mem_read64(longint unsigned addr);
    bit [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i+:8] = mem_read_byte(addr + i);
    return data;
  endfunction

  function automatic void mem_write64(longint unsigned addr, bit [63:0] data, int bytes = 8);
    for (int i = 0; i < bytes; i++) mem_write_byte(addr + i, data[8*i+:8]);
  endfunction

  function automatic bit [255:0] mem_read_beat(longint unsigned addr);
    bit [255:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = mem_read_byte(addr + i);
    return data;
  endfunction

  function automatic void mem_write_beat(longint unsigned addr, bit [255:0] data,
                                         bit [31:0] strobes);
    for (int i = 0; i < 32; i++) if (strobes[i]) mem_write_byte(addr + i, data[8*i+:8]);
  endfunction

  function automatic void mem_clear();
    mem_image.delete();
  endfunction

  // HEX IMAGES
  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Reads the byte-per-word form that objcopy -O verilog writes: "@ADDR" sets
  // the byte address and every further token is one byte. Returns the byte
  // count, or -1 when the file cannot be opened.
  function automatic int mem_load_hex(string path);
    int fd;
    string line;
    longint unsigned addr = 0;
    int loaded = 0;

    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      int pos = 0;
      while (pos < line.len()) begin
        byte c = line.getc(pos);
        if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
          pos++;
        end else if (c == "/" && pos + 1 < line.len() && line.getc(pos + 1) == "/") begin
          break;
        end else if (c == "@") begin
          addr = 0;
          pos++;
          while (pos < line.len() && hex_digit(
              line.getc(pos)
          ) >= 0) begin
            addr = (addr << 4) | hex_digit(line.getc(pos));
            pos++;
          end
        end else begin
          bit [7:0] value = 0;
          while (pos < line.len() && hex_digit(
              line.getc(pos)
          ) >= 0) begin
            value = (value << 4) | hex_digit(line.getc(pos));
            pos++;
          end
          if (hex_digit(c) < 0) pos++;
          else begin
            mem_write_byte(addr, value);
            addr++;
            loaded++;
          end
        end
      end
    end
    $fclose(fd);
    return loaded;
  endfunction

  // Writes every byte ever stored, 16 to a line, with an address line
  // wherever the run of bytes breaks.
  function automatic void mem_dump_hex(string path);
    int fd;
    longint unsigned addr;
    longint unsigned next_addr = 0;
    int column = 0;

    fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("cannot write memory image %s", path);
      return;
    end
    if (mem_image.first(addr)) begin
      do begin
        if (addr != next_addr || column == 16) begin
          if (column != 0) $fwrite(fd, "\n");
          if (addr != next_addr) $fwrite(fd, "@%0h\n", addr);
          column = 0;
        end
        $fwrite(fd, "%s%02h", column == 0 ? "" : " ", mem_image[addr]);
        column++;
        next_addr = addr + 1;
      end while (mem_image.next(
          addr
      ));
      if (column != 0) $fwrite(fd, "\n");
    end
    $fclose(fd);
  endfunction

endpackage
