// =============================================================================
// tb_packet.svh : user packet and its bookkeeping
// =============================================================================

class tb_packet;
  rand bit [7:0]    chan;
  rand bit          cls;
  rand int unsigned len;

  int unsigned      dir;
  longint unsigned  serial;
  byte unsigned     data[];

  // Source side
  bit               complete;
  longint           present_cycle = -1;
  longint           accept_cycle = -1;
  longint           last_accept_cycle = -1;

  // Wire side
  bit               sop_sent;
  int unsigned      sop_epoch;
  longint           sop_cycle = -1;
  longint           eop_cycle = -1;
  longint           eop_abs = -1;
  int unsigned      eop_epoch;

  longint           deliver_cycle = -1;

  // Delivery rules after a reset
  bit               optional;
  bit               must_deliver;
  bit               at_risk;

  constraint c_len {
    len inside {[1 : 1024]};
    len dist {
      [1 : 64]     :/ 40,
      [65 : 256]   :/ 40,
      [257 : 1024] :/ 20
    };
  }

  function void post_randomize();
    fill();
  endfunction

  function void fill();
    data = new[len];
    foreach (data[i]) data[i] = 8'($urandom);
  endfunction

  static function tb_packet make(bit [7:0] chan, bit cls, int unsigned len);
    tb_packet p = new();
    p.chan = chan;
    p.cls  = cls;
    p.len  = len;
    p.fill();
    return p;
  endfunction

  function int unsigned beats();
    return (len + BeatBytes - 1) / BeatBytes;
  endfunction

  function int unsigned records();
    return (len + CellBytes - 1) / CellBytes;
  endfunction

  function string describe();
    return $sformatf("dir %0d chan %0d serial %0d len %0d cls %0d", dir, chan, serial, len, cls);
  endfunction
endclass
