// Stuck-output watchdog, one progress timer and drain flag per output VC.
module okr_tx_wdog (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [  okr_pkg::TimeoutW-1:0] timeout_i,       // 0 disables
    input  logic                           restart_i,       // link-up or port reset
    input  logic [    okr_pkg::NumVcs-1:0] clear_i,         // software ends drain
    input  logic [    okr_pkg::NumVcs-1:0] wait_i,          // a packet waits for credits
    input  logic [    okr_pkg::NumVcs-1:0] sent_i,          // a flit left at the pins
    input  logic [    okr_pkg::NumVcs-1:0] returned_i,      // a credit came back
    input  logic [okr_pkg::CreditCntW-1:0] return_count_i,
    input  logic [    okr_pkg::NumVcs-1:0] taken_i,         // credits of own packets outstanding
    output logic [    okr_pkg::NumVcs-1:0] drain_o
);

  import okr_pkg::*;

  `include "okr_assert.svh"

  localparam int unsigned FlyW = OccW + 1;

  logic [NumVcs-1:0][TimeoutW-1:0] timer_q;
  logic [NumVcs-1:0]               drain_q;
  logic [NumVcs-1:0][    FlyW-1:0] flying_q;
  logic [NumVcs-1:0]               busy;
  logic [NumVcs-1:0]               fire;
  logic [NumVcs-1:0]               release_vc;
  logic [NumVcs-1:0]               progress;

  // FLITS IN FLIGHT
  // A return pays the flits sent before it, never one sent in the same cycle. Flits that
  // wait for the link are not counted, because the port holds them and not the downstream.
  logic [NumVcs-1:0][    FlyW-1:0] flying_left;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      flying_left[v] = flying_q[v];
      if (returned_i[v]) begin
        flying_left[v] = (FlyW'(return_count_i) >= flying_q[v]) ? '0
                         : flying_q[v] - FlyW'(return_count_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flying_q <= '0;
    end else if (restart_i) begin
      flying_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        flying_q[v] <= flying_left[v] + FlyW'(sent_i[v]);
      end
    end
  end

  // TIMERS
  // A VC with no credit of its own packets outstanding waits only for the shared pool or
  // the advertisement, so a return on any VC of the port counts as its progress.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      busy[v] = wait_i[v] || (flying_q[v] != '0);
      progress[v] = returned_i[v] || ((|returned_i) && !taken_i[v]);
      fire[v] = busy[v] && !progress[v] && !restart_i && !drain_q[v]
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
        if (!busy[v] || progress[v] || restart_i || drain_q[v] || fire[v] || (timeout_i == '0))
        begin
          timer_q[v] <= '0;
        end else begin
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
    `OKR_ASSERT(idle_no_drain_a, !busy[v] && !drain_q[v] |=> !drain_q[v])
    `OKR_ASSERT(flying_range_a, sent_i[v] |-> flying_left[v] != '1)
    `OKR_COVER(idle_release_c, drain_q[v] && !returned_i[v] && (|returned_i) && !taken_i[v])
    `OKR_COVER(in_flight_c, (flying_q[v] != '0) && !wait_i[v] && !drain_q[v])
  end

endmodule
