module dgf_issue_ports
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
(
    input logic    [SHARED_LANES-1:0]      valid,
    input rob_id_t [SHARED_LANES-1:0]      rob,
    input logic    [SHARED_LANES-1:0][1:0] need,
    input preg_t   [SHARED_LANES-1:0][1:0] preg,

    output logic  [SHARED_LANES-1:0]                  granted,
    output logic  [SHARED_LANES-1:0][1:0][PORT_W-1:0] port,
    output preg_t [SHARED_PORTS-1:0]                  port_addr
);

  localparam int SumW = 4;

  logic [SHARED_LANES-1:0][SumW-1:0] count;
  logic [SHARED_LANES-1:0][SumW-1:0] older_ports;

  // Ports taken by older micro-ops. A denied older one still counts, which keeps every lane's
  // sum independent of the others' grants. Two valid micro-ops are never the same, so each pair
  // is compared once and the other order is its inverse.
  logic [SHARED_LANES-1:0][SHARED_LANES-1:0] ahead;

  always_comb begin
    for (int l = 0; l < SHARED_LANES; l++) begin
      count[l] = valid[l] ? SumW'(need[l][0]) + SumW'(need[l][1]) : '0;
    end
    for (int l = 0; l < SHARED_LANES; l++) begin
      for (int m = 0; m < SHARED_LANES; m++) begin
        if (m < l) ahead[m][l] = rob_older(rob[m], rob[l]);
        else ahead[m][l] = 1'b0;
      end
    end
    for (int l = 0; l < SHARED_LANES; l++) begin
      for (int m = l + 1; m < SHARED_LANES; m++) ahead[m][l] = !ahead[l][m];
    end
    for (int l = 0; l < SHARED_LANES; l++) begin
      older_ports[l] = '0;
      for (int m = 0; m < SHARED_LANES; m++) begin
        if (valid[m] && ahead[m][l]) older_ports[l] += count[m];
      end
      granted[l] = older_ports[l] + count[l] <= SumW'(SHARED_PORTS);
      port[l][0] = PORT_W'(older_ports[l]);
      port[l][1] = PORT_W'(older_ports[l] + SumW'(need[l][0]));
    end
  end

  always_comb begin
    for (int p = 0; p < SHARED_PORTS; p++) begin
      port_addr[p] = '0;
      for (int l = 0; l < SHARED_LANES; l++) begin
        for (int s = 0; s < 2; s++) begin
          if (valid[l] && granted[l] && need[l][s] && port[l][s] == PORT_W'(p)) begin
            port_addr[p] |= preg[l][s];
          end
        end
      end
    end
  end

endmodule
