// Linhares-PSD-R wrapper, without the classifier.
module lh_psd_r
  import lh_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                adc_valid_i,
    input  logic [     ChW-1:0] adc_channel_i,
    input  logic [ SampleW-1:0] adc_sample_i,
    input  logic                adc_sat_i,
    input  logic [     TsW-1:0] timestamp_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [        31:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic [        31:0] m_axis_tdata_o,
    output logic                m_axis_tvalid_o,
    input  logic                m_axis_tready_i,
    output logic                m_axis_tlast_o,
    output logic                irq_o
);

  lh_top #(
      .Variant(VariantR)
  ) u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adc_valid_i(adc_valid_i),
      .adc_channel_i(adc_channel_i),
      .adc_sample_i(adc_sample_i),
      .adc_sat_i(adc_sat_i),
      .timestamp_i(timestamp_i),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .m_axis_tdata_o(m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o(m_axis_tlast_o),
      .irq_o(irq_o)
  );

endmodule
