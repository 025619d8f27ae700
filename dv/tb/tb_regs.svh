// =============================================================================
// tb_regs.svh : register port driver and response check
// =============================================================================

class tb_regs;

  reg_req_t    todo                 [$];
  logic        req_valid;
  reg_req_t    req;
  logic        rsp_owed;
  reg_req_t    rsp_req;
  xdata_t      results              [$];
  int unsigned responses;

  // A test sets present_in_reset to show queued requests while rst_ni is low
  bit          present_in_reset;
  longint      reset_request_cycles [$];

  function new();
    present_in_reset = 1'b0;
    reset();
  endfunction

  function void reset();
    req_valid = 1'b0;
    rsp_owed  = 1'b0;
  endfunction

  static function reg_req_t request(logic [REG_ADDR_W-1:0] addr, bit write, xdata_t wdata);
    reg_req_t r;
    r.addr  = addr;
    r.write = write;
    r.wdata = wdata;
    return r;
  endfunction

  function void push(logic [REG_ADDR_W-1:0] addr, bit write, xdata_t wdata);
    todo.push_back(request(addr, write, wdata));
  endfunction

  function void observe(tb_sample_t s);
    if (rsp_owed) begin
      if (!s.reg_rsp_valid) begin
        tb_error($sformatf("no register response for address %h", rsp_req.addr));
      end else begin
        if (rsp_req.write && s.reg_rsp_rdata != '0) begin
          tb_error($sformatf("register write to %h returned %h", rsp_req.addr, s.reg_rsp_rdata));
        end
        results.push_back(s.reg_rsp_rdata);
        responses++;
      end
    end else if (s.reg_rsp_valid) begin
      tb_error("register response with no request");
    end
    rsp_owed = req_valid;
    rsp_req  = req;
  endfunction

  // A request seen at an edge with rst_ni low is not taken and owed nothing
  function void observe_reset();
    if (req_valid) reset_request_cycles.push_back(tb_cycle);
    rsp_owed = 1'b0;
  endfunction

  function void decide(bit presentable);
    req_valid = (presentable || present_in_reset) && todo.size() > 0;
    if (req_valid) req = todo.pop_front();
  endfunction

  function void drive(inout tb_drive_t d);
    d.reg_req_valid = req_valid;
    d.reg_req       = req_valid ? req : '0;
  endfunction

endclass
