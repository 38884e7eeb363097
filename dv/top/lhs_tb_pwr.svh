// =============================================================================
// lhs_tb_pwr.svh
// Power controller model and RAS sink
// =============================================================================

// ===========================================================================
// Power controller
// ===========================================================================

class lhs_pwr_event;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] prev_level;
  time                t_req;
  time                t_ack;
  bit                 done;
endclass

class lhs_pwr_model;

  virtual lhs_pwr_if  vif;
  logic [LEVEL_W-1:0] level_acked;
  logic [LEVEL_W-1:0] level_req;
  bit                 in_request;
  bit                 started;
  lhs_pwr_event       history[$];
  int unsigned        ack_timeout_cycles;

  function new(virtual lhs_pwr_if vif);
    this.vif                = vif;
    this.ack_timeout_cycles = 400000;
  endfunction

  function void idle();
    vif.req   <= 1'b0;
    vif.level <= '0;
  endfunction

  // One four-phase request. Returns once the acknowledge has fallen again.
  // Inputs change at a falling edge of clk_i, so every change is sampled at
  // a well-defined central edge.
  task request(input logic [LEVEL_W-1:0] level);
    lhs_pwr_event ev = new();
    int unsigned  n;
    while (vif.ack !== 1'b0) begin
      @(posedge vif.clk_i);
    end
    @(negedge vif.clk_c_i);
    vif.level <= level;
    @(posedge vif.clk_i);
    @(negedge vif.clk_c_i);
    vif.req       <= 1'b1;
    in_request    = 1'b1;
    level_req     = level;
    ev.level      = level;
    ev.prev_level = level_acked;
    ev.t_req      = $time;
    history.push_back(ev);
    n = 0;
    while (vif.ack !== 1'b1) begin
      @(posedge vif.clk_i);
      n++;
      if (n > ack_timeout_cycles) begin
        tb_error($sformatf("power controller: no acknowledge for level %0d", level));
        break;
      end
    end
    ev.t_ack    = $time;
    ev.done     = 1'b1;
    level_acked = level;
    started     = 1'b1;
    @(posedge vif.clk_i);
    @(negedge vif.clk_c_i);
    vif.req    <= 1'b0;
    n = 0;
    while (vif.ack !== 1'b0) begin
      @(posedge vif.clk_i);
      n++;
      if (n > 1000) begin
        tb_error("power controller: acknowledge never fell");
        break;
      end
    end
    in_request = 1'b0;
  endtask

endclass

// ===========================================================================
// RAS sink
// ===========================================================================

class lhs_ras_item;
  lhs_ras_t data;
  time      t;
endclass

class lhs_ras_sink;

  virtual lhs_ras_if vif;
  int unsigned       ready_pct;
  lhs_ras_item       reports[$];

  function new(virtual lhs_ras_if vif);
    this.vif       = vif;
    this.ready_pct = 50;
  endfunction

  task run();
    vif.ready <= 1'b0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni && vif.valid && vif.ready) begin
        lhs_ras_item r = new();
        r.data = vif.data;
        r.t    = $time;
        reports.push_back(r);
      end
      vif.ready <= tb_chance(ready_pct);
    end
  endtask

  function int count(ras_event_e ev, logic [PART_W-1:0] part, status_e status);
    int n = 0;
    foreach (reports[i]) begin
      if (reports[i].data.event_code == ev && reports[i].data.part == part
          && reports[i].data.status == status) begin
        n++;
      end
    end
    return n;
  endfunction

endclass
