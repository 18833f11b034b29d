// =============================================================================
// tb_apb.svh : APB4 master driver
// =============================================================================

class tb_apb_req;
  bit          write;
  bit [11:0]   addr;
  bit [31:0]   wdata;
  bit [3:0]    strb = 4'hF;
  bit [31:0]   rdata;
  bit          err;
  bit          done;
  longint      start_cycle;
  longint      end_cycle;
endclass

class tb_apb_driver;
  int unsigned  inst;
  tb_apb_req    queue[$];
  tb_apb_req    current;
  int unsigned  phase;

  // Drive values
  bit           psel;
  bit           penable;
  bit           pwrite;
  bit [11:0]    paddr;
  bit [31:0]    pwdata;
  bit [3:0]     pstrb;

  int unsigned  timeout = 2000;

  function new(int unsigned inst);
    this.inst = inst;
  endfunction

  function tb_apb_req post(bit write, bit [11:0] addr, bit [31:0] wdata = 0);
    tb_apb_req r = new();
    r.write = write;
    r.addr  = addr;
    r.wdata = wdata;
    queue.push_back(r);
    return r;
  endfunction

  function void start(longint cycle);
    current = queue.pop_front();
    current.start_cycle = cycle;
    psel    = 1;
    penable = 0;
    pwrite  = current.write;
    paddr   = current.addr;
    pwdata  = current.wdata;
    pstrb   = current.write ? current.strb : 4'h0;
    phase   = 1;
  endfunction

  function void step(longint cycle, bit pready, bit [31:0] prdata, bit pslverr);
    case (phase)
      1: begin
        penable = 1;
        phase   = 2;
      end
      2: begin
        if (pready) begin
          current.rdata     = prdata;
          current.err       = pslverr;
          current.done      = 1;
          current.end_cycle = cycle;
          psel    = 0;
          penable = 0;
          phase   = 0;
        end else if (cycle - current.start_cycle > timeout) begin
          tb_fail($sformatf("inst %0d APB access to %h got no PREADY in %0d cycles",
                            inst, current.addr, timeout));
        end
      end
      default: ;
    endcase
    if (phase == 0 && queue.size() > 0) start(cycle);
  endfunction
endclass
