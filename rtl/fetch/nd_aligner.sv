// Bundle aligner over the three-line window of the fetch buffer.
module nd_aligner
  import nd_pkg::*;
#(
    localparam int unsigned WindowLines = 3,
    localparam int unsigned LineParcels = FetchW / ParcelW,
    localparam int unsigned WindowParcels = WindowLines * LineParcels,
    localparam int unsigned Words = FetchW / EccDataW,
    localparam int unsigned OffW = $clog2(LineParcels),
    localparam int unsigned BundleParcels = MaxSyl * SylParcels
) (
    input  logic [WindowLines*FetchW-1:0]           window_i,
    input  logic [ WindowLines*Words-1:0]           double_i,
    input  logic [       WindowLines-1:0]           fault_i,
    input  logic [                   1:0]           lines_i,      // lines present, 0 to 3
    input  logic [              OffW-1:0]           offset_i,
    output logic                                    valid_o,
    output logic [             NsylW-1:0]           nsyl_o,
    output logic [            MaxSyl-1:0][SylW-1:0] syl_o,
    output logic                                    ecc_err_o,
    output logic                                    fault_o,
    output logic [                   1:0]           lines_used_o  // lines left behind
);

  localparam int unsigned EndW = OffW + 2;

  // PARCEL FLAGS
  logic [WindowParcels-1:0] parcel_double;
  logic [WindowParcels-1:0] parcel_fault;

  always_comb begin
    for (int i = 0; i < WindowParcels; i++) begin
      parcel_double[i] = double_i[i/2];
      parcel_fault[i]  = fault_i[i/LineParcels];
    end
  end

  // SHIFT TO THE BUNDLE START
  logic [      BundleW-1:0] shifted;
  logic [BundleParcels-1:0] bundle_double;
  logic [BundleParcels-1:0] bundle_fault;

  assign shifted = window_i[{2'b00, offset_i, 4'b0000}+:BundleW];
  assign bundle_double = parcel_double[{2'b00, offset_i}+:BundleParcels];
  assign bundle_fault = parcel_fault[{2'b00, offset_i}+:BundleParcels];

  // STOP-BIT SCAN
  logic [MaxSyl-1:0] present;
  logic [MaxSyl-1:0] syl_fault;
  logic [ NsylW-1:0] length;

  always_comb begin
    for (int k = 0; k < MaxSyl; k++) begin
      present[k]   = {lines_i, 4'b0000} >= {2'b00, offset_i} + 6'(SylParcels * (k + 1));
      syl_fault[k] = |bundle_fault[SylParcels*k+:SylParcels];
    end
  end

  always_comb begin
    logic done;
    done = 1'b0;
    valid_o = 1'b0;
    fault_o = 1'b0;
    length = NsylW'(MaxSyl);
    for (int k = 0; k < MaxSyl; k++) begin
      if (!done) begin
        if (!present[k]) begin
          done = 1'b1;
        end else if (syl_fault[k]) begin
          done = 1'b1;
          valid_o = 1'b1;
          fault_o = 1'b1;
        end else if (shifted[SylW*k+StopBit] || k == MaxSyl - 1) begin
          done = 1'b1;
          valid_o = 1'b1;
          length = NsylW'(k + 1);
        end
      end
    end
  end

  // BUNDLE OUT
  logic [BundleParcels-1:0] used;

  always_comb begin
    for (int i = 0; i < BundleParcels; i++) begin
      used[i] = i < SylParcels * int'(length);
    end
    for (int k = 0; k < MaxSyl; k++) begin
      syl_o[k] = (k < int'(length) && !fault_o) ? shifted[SylW*k+:SylW] : '0;
    end
    nsyl_o = fault_o ? NsylW'(1) : length;
    ecc_err_o = !fault_o && |(bundle_double & used);
    lines_used_o = 2'((EndW'(offset_i) + EndW'(SylParcels) * EndW'(length)) >> OffW);
  end

endmodule
