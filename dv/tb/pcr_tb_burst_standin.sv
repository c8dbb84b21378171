// a second instance of the reference model in place of pcr_top, to run the burst tests and
// their channel checks before the design elaborates
module pcr_tb_burst_standin #(
    parameter int LANES = 48
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                s_tvalid_i,
    input  logic [LANES*40-1:0] s_tdata_i,
    output logic                m_tvalid_o,
    output logic [ LANES*8-1:0] m_tdata_o,
    output logic [   LANES-1:0] m_tkeep_o,
    output logic [   LANES*6:0] m_tuser_o,
    output logic                m_tlast_o,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [        11:0] paddr_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [        31:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o
);
  import pcr_tb_pkg::*;
  import pcr_tb_burst_pkg::*;

  chandle model;
  longint edges;
  bit was_reset;
  int access_clocks;
  int irq_next;
  pcr_expected pending[$];

  initial begin
    model = pcr_model_new(LANES, 1);
    m_tvalid_o = 0;
    m_tdata_o = '0;
    m_tkeep_o = '0;
    m_tuser_o = '0;
    m_tlast_o = 0;
    pready_o = 0;
    prdata_o = '0;
    pslverr_o = 0;
    irq_o = 0;
  end

  always @(posedge clk_i) edges++;

  // the inputs of the coming edge are stable one unit after the falling edge
  always @(negedge clk_i) begin
    longint upcoming;
    #1;
    upcoming   = edges + 1;
    m_tvalid_o = 0;
    m_tdata_o  = '0;
    m_tkeep_o  = '0;
    m_tuser_o  = '0;
    m_tlast_o  = 0;
    pready_o   = 0;
    prdata_o   = '0;
    pslverr_o  = 0;
    if (!rst_ni) begin
      if (!was_reset) pcr_model_reset(model);
      was_reset = 1;
      pending.delete();
      access_clocks = 0;
      irq_o = 0;
      irq_next = 0;
    end else begin
      was_reset = 0;
      irq_o = irq_next[0];
      if (s_tvalid_i) pcr_model_beat_in(model, upcoming, s_tdata_i);
      if (psel_i && penable_i) begin
        access_clocks++;
        if (access_clocks == 2) begin
          automatic int data = 0;
          automatic int err;
          if (pwrite_i)
            err = pcr_model_apb_write(
              model, upcoming, int'(paddr_i), int'(pwdata_i), int'(pstrb_i)
            );
          else err = pcr_model_apb_read(model, upcoming, int'(paddr_i), data);
          pready_o = 1;
          prdata_o = data;
          pslverr_o = err[0];
          access_clocks = 0;
        end
      end else begin
        access_clocks = 0;
      end
      irq_next = pcr_model_irq(model, upcoming);
      begin
        out_data_t data;
        out_keep_t keep;
        out_user_t user;
        int last;
        longint out_edge;
        while (pcr_model_beat_out(
            model, data, keep, user, last, out_edge
        ) != 0) begin
          automatic pcr_expected beat = new();
          beat.edge_number = out_edge;
          beat.tdata = data;
          beat.tkeep = keep;
          beat.tuser = user;
          beat.tlast = last;
          pending.push_back(beat);
        end
      end
      if (pending.size() > 0 && pending[0].edge_number == upcoming) begin
        automatic pcr_expected beat = pending.pop_front();
        m_tvalid_o = 1;
        m_tdata_o  = beat.tdata;
        m_tkeep_o  = beat.tkeep;
        m_tuser_o  = beat.tuser;
        m_tlast_o  = beat.tlast[0];
      end
    end
  end

endmodule
