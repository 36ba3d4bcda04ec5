// Testbench memory shared by the AXI memory model and the reference model

package slr_tb_mem_pkg;

  // sparse store of 32-bit words, keyed by word address
  int unsigned words[longint unsigned];

  // address ranges that answer with an error response
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
  } err_range_t;

  err_range_t err_ranges[$];

  // address ranges whose reads and write responses are held until released
  err_range_t hold_ranges[$];

  // reads of one stream ID in an address range, held until released
  typedef struct {
    int              user;
    longint unsigned lo;
    longint unsigned hi;
  } user_hold_t;

  user_hold_t user_holds[$];

  // address ranges whose write responses come a number of cycles later
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
  } delay_range_t;

  delay_range_t write_delay_ranges[$];

  function automatic void write32(longint unsigned addr, int unsigned data);
    words[addr >> 2] = data;
  endfunction

  function automatic int unsigned read32(longint unsigned addr);
    longint unsigned key = addr >> 2;
    if (words.exists(key)) begin
      return words[key];
    end
    return 32'h0;
  endfunction

  function automatic void write16(longint unsigned addr, shortint unsigned data);
    int unsigned word = read32(addr);
    if (addr[1]) begin
      word[31:16] = data;
    end else begin
      word[15:0] = data;
    end
    write32(addr, word);
  endfunction

  function automatic shortint unsigned read16(longint unsigned addr);
    int unsigned word = read32(addr);
    return addr[1] ? word[31:16] : word[15:0];
  endfunction

  function automatic void write8(longint unsigned addr, byte unsigned data);
    int unsigned word = read32(addr);
    word[8*addr[1:0]+:8] = data;
    write32(addr, word);
  endfunction

  // error response of an address, OKAY when no range holds it
  function automatic bit [1:0] resp_of(longint unsigned addr);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].lo && addr <= err_ranges[i].hi) begin
        return err_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic void add_err_range(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    err_range_t r;
    r.lo = lo;
    r.hi = hi;
    r.resp = resp;
    err_ranges.push_back(r);
  endfunction

  function automatic void add_hold_range(longint unsigned lo, longint unsigned hi);
    err_range_t r;
    r.lo = lo;
    r.hi = hi;
    r.resp = 2'b00;
    hold_ranges.push_back(r);
  endfunction

  function automatic void add_user_hold(int user, longint unsigned lo, longint unsigned hi);
    user_hold_t r;
    r.user = user;
    r.lo = lo;
    r.hi = hi;
    user_holds.push_back(r);
  endfunction

  function automatic void release_holds();
    hold_ranges.delete();
    user_holds.delete();
  endfunction

  function automatic bit held(longint unsigned addr);
    foreach (hold_ranges[i]) begin
      if (addr >= hold_ranges[i].lo && addr <= hold_ranges[i].hi) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit read_held(longint unsigned addr, int user);
    foreach (user_holds[i]) begin
      if (user == user_holds[i].user && addr >= user_holds[i].lo && addr <= user_holds[i].hi) begin
        return 1'b1;
      end
    end
    return held(addr);
  endfunction

  function automatic void add_write_delay(longint unsigned lo, longint unsigned hi,
                                         int unsigned cycles);
    delay_range_t r;
    r.lo = lo;
    r.hi = hi;
    r.cycles = cycles;
    write_delay_ranges.push_back(r);
  endfunction

  function automatic int unsigned write_delay(longint unsigned addr);
    foreach (write_delay_ranges[i]) begin
      if (addr >= write_delay_ranges[i].lo && addr <= write_delay_ranges[i].hi) begin
        return write_delay_ranges[i].cycles;
      end
    end
    return 0;
  endfunction

  function automatic void clear();
    words.delete();
    err_ranges.delete();
    hold_ranges.delete();
    user_holds.delete();
    write_delay_ranges.delete();
  endfunction

endpackage
