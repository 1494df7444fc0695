module drn_tb_fe
  import drn_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic             [   MAX_INPUTS-1:0] in_valid,
    input  logic             [ 4*MAX_INPUTS-1:0] in_i,
    input  logic             [ 4*MAX_INPUTS-1:0] in_q,
    output logic             [   MAX_INPUTS-1:0] strobe,
    output logic             [   MAX_INPUTS-1:0] sample_valid,
    output drn_sample_t      [   MAX_INPUTS-1:0] sample,
    output logic             [   MAX_INPUTS-1:0] snap_valid,
    output drn_snap_sample_t [   MAX_INPUTS-1:0] snap_sample,
    input  drn_cap_ctl_t                         cap_ctl,
    input  logic             [      INPUT_W-1:0] reg_sel,
    input  drn_reg_req_t                         reg_req,
    output drn_reg_rsp_t                         reg_rsp,
    output logic             [   MAX_INPUTS-1:0] evt_sat,
    output logic             [   MAX_INPUTS-1:0] evt_blank_cap
);

  drn_reg_rsp_t [MAX_INPUTS-1:0] rsp;

  for (genvar n = 0; n < MAX_INPUTS; n++) begin : g_fe
    drn_reg_req_t req;

    always_comb begin
      req = reg_req;
      req.valid = reg_req.valid && (reg_sel == INPUT_W'(n));
    end

    drn_fe #(
        .Cfg  (DRN_CFG_LARGE),
        .INDEX(n)
    ) u_fe (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid[n]),
        .in_i         (in_i[4*n+:4]),
        .in_q         (in_q[4*n+:4]),
        .master_strobe(strobe[0]),
        .strobe       (strobe[n]),
        .sample_valid (sample_valid[n]),
        .sample       (sample[n]),
        .snap_valid   (snap_valid[n]),
        .snap_sample  (snap_sample[n]),
        .cap_ctl      (cap_ctl),
        .reg_req      (req),
        .reg_rsp      (rsp[n]),
        .evt_blank_cap(evt_blank_cap[n]),
        .evt_sat      (evt_sat[n])
    );
  end

  assign reg_rsp = (reg_sel < INPUT_W'(MAX_INPUTS)) ? rsp[reg_sel] : '0;

endmodule
