// Finish tag of a WFQ decision whose start tag is held within one charge of virtual time.
module hum_tx_start_bound #(
    parameter int unsigned TAG_W = 20,
    parameter int unsigned QUO_W = 16
) (
    input  logic [TAG_W-1:0] tag,      // start tag as stored
    input  logic [TAG_W-1:0] vtime,
    input  logic [QUO_W-1:0] quo,      // integer part of the charge
    input  logic             extra,    // the charge adds the residue unit
    output logic [TAG_W-1:0] lead,     // tag less virtual time
    output logic [TAG_W-1:0] finish,   // held finish tag less virtual time
    output logic [TAG_W-1:0] charged,  // held finish tag, virtual time added back
    output logic             high      // start held at the quotient and one unit ahead
);

  logic [TAG_W-1:0] open_finish;
  logic [TAG_W-1:0] over;  // start tag past the quotient and one unit
  logic             low;  // finish tag behind virtual time
  logic [TAG_W-1:0] high_finish;

  assign lead = tag - vtime;
  assign open_finish = lead + TAG_W'(quo) + TAG_W'(extra);
  assign over = lead - TAG_W'(quo) - TAG_W'(2);
  assign low = open_finish[TAG_W-1];
  assign high = !low && !over[TAG_W-1];
  assign high_finish = TAG_W'({quo, 1'b1}) + TAG_W'(extra);

  always_comb begin
    if (low) finish = '0;
    else if (high) finish = high_finish;
    else finish = open_finish;
  end

  // The charged tag is vtime + finish, formed from the tag itself so that no
  // adder follows the select.
  always_comb begin
    if (low) charged = vtime;
    else if (high) charged = vtime + high_finish;
    else charged = tag + TAG_W'(quo) + TAG_W'(extra);
  end

endmodule
