// Stuck-output watchdog, one progress timer and drain flag per output VC.
module okr_tx_wdog (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [okr_pkg::TimeoutW-1:0] timeout_i,   // 0 disables
    input  logic                         restart_i,   // link-up or port reset
    input  logic [  okr_pkg::NumVcs-1:0] clear_i,     // software ends drain
    input  logic [  okr_pkg::NumVcs-1:0] busy_i,      // credits taken or a packet waiting
    input  logic [  okr_pkg::NumVcs-1:0] returned_i,  // a credit came back
    input  logic [  okr_pkg::NumVcs-1:0] taken_i,     // credits of own packets outstanding
    input  logic [  okr_pkg::NumVcs-1:0] hold_i,      // could start, but the port holds it
    output logic [  okr_pkg::NumVcs-1:0] drain_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  logic [NumVcs-1:0][TimeoutW-1:0] timer_q;
  logic [NumVcs-1:0]               drain_q;
  logic [NumVcs-1:0]               fire;
  logic [NumVcs-1:0]               release_vc;
  logic [NumVcs-1:0]               progress;

  // TIMERS
  // A VC with no credit of its own packets outstanding waits only for the shared pool or
  // the advertisement, so a return on any VC of the port counts as its progress.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      progress[v] = returned_i[v] || ((|returned_i) && !taken_i[v]);
      fire[v] = busy_i[v] && !progress[v] && !hold_i[v] && !restart_i && !drain_q[v]
                && (timeout_i != '0) && ((timer_q[v] + 1'b1) >= timeout_i);
    end
  end

  // DRAIN END
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      release_vc[v] = restart_i || clear_i[v] || progress[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      drain_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!busy_i[v] || progress[v] || restart_i || drain_q[v] || fire[v]
            || (timeout_i == '0)) begin
          timer_q[v] <= '0;
        end else if (!hold_i[v]) begin
          timer_q[v] <= timer_q[v] + 1'b1;
        end
        if (release_vc[v]) begin
          drain_q[v] <= 1'b0;
        end else if (fire[v]) begin
          drain_q[v] <= 1'b1;
        end
      end
    end
  end

  assign drain_o = drain_q;

  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc_checks
    `OKR_ASSERT(timer_bound_a, (timeout_i != '0) |-> timer_q[v] < timeout_i || $changed(timeout_i))
    `OKR_ASSERT(idle_release_a, drain_q[v] && (|returned_i) && !taken_i[v] |=> !drain_q[v])
    `OKR_ASSERT(hold_no_drain_a, hold_i[v] && !drain_q[v] |=> !drain_q[v])
    `OKR_COVER(idle_release_c, drain_q[v] && !returned_i[v] && (|returned_i) && !taken_i[v])
  end

endmodule
