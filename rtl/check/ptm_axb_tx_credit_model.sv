// Transmit credits by PCIe's flow control rule, for the arbiter's checker and its proof
module ptm_axb_tx_credit_model
  import ptm_axb_pkg::*;
#(
    parameter int CLASSES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic link_rise,

    input logic [  CLASSES-1:0] start,
    input logic [FC_DATA_W-1:0] data_needed[CLASSES],

    input logic [ FC_HDR_W-1:0] tl_tx_fc_ph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_pd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_nph,
    input logic [FC_DATA_W-1:0] tl_tx_fc_npd,
    input logic [ FC_HDR_W-1:0] tl_tx_fc_cplh,
    input logic [FC_DATA_W-1:0] tl_tx_fc_cpld,
    input logic [   FC_NUM-1:0] tl_tx_fc_inf,

    output logic [CLASSES-1:0] credit_ok
);

  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;

  // limits, registered as tl_link_up is
  logic [ FC_HDR_W-1:0] header_limit    [CLASSES];
  logic [FC_DATA_W-1:0] data_limit      [CLASSES];
  logic [  CLASSES-1:0] header_infinite;
  logic [  CLASSES-1:0] data_infinite;
  logic [ FC_HDR_W-1:0] header_used     [CLASSES];
  logic [FC_DATA_W-1:0] data_used       [CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_limit <= '{default: '0};
      data_limit <= '{default: '0};
      header_infinite <= '0;
      data_infinite <= '0;
    end else begin
      header_limit[CLASS_P] <= tl_tx_fc_ph;
      header_limit[CLASS_NP] <= tl_tx_fc_nph;
      header_limit[CLASS_CPL] <= tl_tx_fc_cplh;
      data_limit[CLASS_P] <= tl_tx_fc_pd;
      data_limit[CLASS_NP] <= tl_tx_fc_npd;
      data_limit[CLASS_CPL] <= tl_tx_fc_cpld;
      header_infinite <= {tl_tx_fc_inf[FC_CPLH], tl_tx_fc_inf[FC_NPH], tl_tx_fc_inf[FC_PH]};
      data_infinite <= {tl_tx_fc_inf[FC_CPLD], tl_tx_fc_inf[FC_NPD], tl_tx_fc_inf[FC_PD]};
    end
  end

  // room for one header and the data
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      logic [ FC_HDR_W-1:0] header_left;
      logic [FC_DATA_W-1:0] data_left;
      header_left = header_limit[c] - header_used[c] - FC_HDR_W'(1);
      data_left = data_limit[c] - data_used[c] - data_needed[c];
      credit_ok[c] = (header_infinite[c] || !header_left[FC_HDR_W-1]
                      || (header_left[FC_HDR_W-2:0] == '0))
          && (data_infinite[c] || (data_needed[c] == '0) || !data_left[FC_DATA_W-1]
              || (data_left[FC_DATA_W-2:0] == '0));
    end
  end

  // used counts
  for (genvar c = 0; c < CLASSES; c++) begin : g_used
    always_ff @(posedge clk) begin
      if (!rst_n || link_rise) begin
        header_used[c] <= '0;
        data_used[c]   <= '0;
      end else if (start[c]) begin
        header_used[c] <= header_used[c] + 1'b1;
        data_used[c]   <= data_used[c] + data_needed[c];
      end
    end
  end

endmodule
