// APB4 requester

class oui_apb_op;
  bit            write;
  bit     [11:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb        = 4'hf;
  bit            done        = 0;
  bit            aborted     = 0;
  bit     [31:0] rdata;
  bit            slverr;
  longint        done_cycle;
endclass

class oui_apb_driver;

  typedef enum int {
    IDLE,
    SETUP,
    ACCESS
  } state_e;

  virtual oui_apb_if vif;
  oui_tb_cfg         cfg;

  oui_apb_op         op_q [$];
  oui_apb_op         current;
  state_e            state     = IDLE;

  // register shadow
  oui_regs           regs;

  function new(virtual oui_apb_if vif, oui_tb_cfg cfg, oui_regs regs);
    this.vif  = vif;
    this.cfg  = cfg;
    this.regs = regs;
    idle_bus();
  endfunction

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'($urandom());
    vif.paddr = 12'($urandom());
    vif.pwdata = $urandom();
    vif.pstrb = 4'($urandom());
    vif.pprot = 3'b000;
  endfunction

  function oui_apb_op write(bit [11:0] addr, bit [31:0] data);
    oui_apb_op op;
    op = new;
    op.write = 1;
    op.addr = addr;
    op.data = data;
    op_q.push_back(op);
    return op;
  endfunction

  function oui_apb_op read(bit [11:0] addr);
    oui_apb_op op;
    op = new;
    op.write = 0;
    op.addr = addr;
    op_q.push_back(op);
    return op;
  endfunction

  function bit busy();
    return state != IDLE || op_q.size() > 0;
  endfunction

  // abandon the access in flight
  function void reset_begins();
    if (current != null) begin
      current.aborted = 1;
      current.done = 1;
      current = null;
    end
    vif.done_q.delete();
    state = IDLE;
    idle_bus();
  endfunction

  function void tick(longint now, bit rst_n_next);
    // complete the last access
    if (state == ACCESS && vif.done_q.size() > 0) begin
      logic [32:0] raw;
      raw = vif.done_q.pop_front();
      current.rdata = raw[31:0];
      current.slverr = raw[32];
      current.done_cycle = now;
      current.done = 1;
      if (current.write)
        regs.write_done(now, current.addr, current.data, current.strb, current.slverr);
      oui_log::debug($sformatf(
                     "APB %0s %03h data %08h slverr %0d at cycle %0d",
                     current.write ? "write" : "read",
                     current.addr,
                     current.write ? current.data : current.rdata,
                     current.slverr,
                     now
                     ));
      current = null;
      state = IDLE;
    end

    // flag a stray completion
    if (vif.done_q.size() > 0) begin
      oui_log::error("APB completion with no access in flight");
      vif.done_q.delete();
    end

    // advance the bus phase
    case (state)
      SETUP: begin
        vif.penable = 1'b1;
        state = ACCESS;
      end
      ACCESS: ;
      default: begin
        idle_bus();
        if (op_q.size() > 0 && rst_n_next) begin
          current = op_q.pop_front();
          vif.psel = 1'b1;
          vif.penable = 1'b0;
          vif.pwrite = current.write;
          vif.paddr = current.addr;
          vif.pwdata = current.write ? current.data : $urandom();
          vif.pstrb = current.write ? current.strb : 4'h0;
          state = SETUP;
        end
      end
    endcase
  endfunction

endclass
