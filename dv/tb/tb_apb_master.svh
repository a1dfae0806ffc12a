// =============================================================================
// tb_apb_master.svh : APB4 requester bus-functional model
// =============================================================================

class tb_apb_op;
  bit            write;
  bit     [11:0] addr;
  bit     [31:0] wdata;
  bit     [ 3:0] strb     = 4'hF;
  bit     [31:0] rdata;
  bit            slverr;
  bit            done;
  longint        t_access = -1;
endclass

class tb_apb_master;
  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } phase_e;

  virtual tb_apb_if vif;
  tb_apb_op         queue       [$];
  tb_apb_op         current;
  phase_e           phase;
  int               wait_cycles;
  bit               in_reset;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void drive();
    opd_apb_req_t req;
    req = vif.req;

    if (!vif.rst_ni) begin
      vif.req = '0;
      return;
    end

    case (phase)
      ApbIdle: begin
        req.psel    = 1'b0;
        req.penable = 1'b0;
        if (queue.size() != 0) begin
          current     = queue.pop_front();
          req         = '0;
          req.psel    = 1'b1;
          req.paddr   = current.addr;
          req.pwrite  = current.write;
          req.pwdata  = current.write ? current.wdata : 32'h0;
          req.pstrb   = current.write ? current.strb : 4'h0;
          phase       = ApbSetup;
          wait_cycles = 0;
        end
      end
      ApbSetup: begin
        req.penable = 1'b1;
        phase       = ApbAccess;
      end
      default: ;
    endcase
    vif.req = req;
  endfunction

  function void sample ();
    opd_apb_rsp_t rsp;
    rsp = vif.rsp;

    if (!vif.rst_ni) begin
      if (rsp.pready) tb_log::error("APB pready high in reset");
      if (current != null) begin
        current.slverr = 1'b1;
        current.done   = 1'b1;
        current        = null;
      end
      foreach (queue[i]) begin
        queue[i].slverr = 1'b1;
        queue[i].done   = 1'b1;
      end
      queue.delete();
      phase    = ApbIdle;
      in_reset = 1'b1;
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      if (rsp.pready && phase != ApbAccess)
        tb_log::error("APB pready high in the cycle after reset");
    end

    if (phase != ApbAccess) return;

    if (!rsp.pready) begin
      if (wait_cycles == 0)
        tb_log::error($sformatf(
                      "APB access to %h not completed in its first access phase", current.addr));
      wait_cycles++;
      return;
    end

    current.rdata    = rsp.prdata;
    current.slverr   = rsp.pslverr;
    current.t_access = longint'(tb_log::cycle);
    current.done     = 1'b1;
    current          = null;
    phase            = ApbIdle;
    tb_log::note_progress();
  endfunction

  task automatic access (tb_apb_op op);
    queue.push_back(op);
    while (!op.done) @(posedge vif.clk_i);
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    tb_apb_op op;
    op       = new();
    op.write = 1'b1;
    op.addr  = addr;
    op.wdata = data;
    access (op);
    slverr = op.slverr;
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    tb_apb_op op;
    op      = new();
    op.addr = addr;
    access (op);
    data   = op.rdata;
    slverr = op.slverr;
  endtask
endclass
