// Part-by-part pick among the buffered copies of a stride or range row.
module esn_bvmem_pick
  import esn_pkg::*;
#(
    parameter int unsigned NumColumns = NumCols,
    parameter int unsigned ColumnBits = 1,
    localparam int unsigned RowW = NumColumns * ColumnBits,
    localparam int unsigned NumParts = (RowW + PartBits - 1) / PartBits
) (
    input logic [NumCopies-1:0][RowW-1:0] buffer_data,
    input logic [NumCopies-1:0][NumParts-1:0] buffer_parity,
    input logic [NumCopies-1:0][NumParts-1:0] part_bad,
    input logic keep_own,  // a part bad in every copy keeps each copy's own
    input logic [NumCopies-1:0] source_bad,  // copy source column reads bad
    input logic [NumCopies-1:0][ColumnBits-1:0] target_value,
    input logic [RowW-1:0] target_bits,
    input logic [NumParts-1:0][ColumnBits-1:0] target_code,  // target code bits in each part
    input logic [NumParts-1:0] target_parts,
    output logic [NumCopies-1:0][RowW-1:0] write_data,
    output logic [NumCopies-1:0][NumParts-1:0] write_parity
);

  // SOURCE COPY
  // A copied column takes its bits from the first copy whose source part
  // reads good, whichever copy the target part comes from.
  logic [ NumCopies-1:0] source_pick;
  logic [ColumnBits-1:0] source_value;
  logic                  source_lost;

  always_comb begin
    source_pick = '0;
    for (int copy = NumCopies - 1; copy >= 0; copy--) begin
      if (!source_bad[copy]) begin
        source_pick = NumCopies'(1) << copy;
      end
    end
    if (source_pick == '0) begin
      source_pick[0] = 1'b1;
    end
    source_value = '0;
    for (int copy = 0; copy < NumCopies; copy++) begin
      source_value |= target_value[copy] & {ColumnBits{source_pick[copy]}};
    end
  end

  assign source_lost = &source_bad;

  // PARTS
  for (genvar part = 0; part < NumParts; part++) begin : gen_part
    localparam int unsigned PartLsb = part * PartBits;
    localparam int unsigned PartSize = (RowW - PartLsb < PartBits) ? RowW - PartLsb : PartBits;

    logic [ NumCopies-1:0] pick;
    logic                  any_good;
    logic [  PartSize-1:0] picked_data;
    logic                  picked_parity;
    logic [ColumnBits-1:0] picked_value;
    logic [ColumnBits-1:0] value_fix;
    logic [  PartSize-1:0] data_fix;
    logic                  poison;

    // first copy that reads good, copy 0 when none does
    always_comb begin
      pick = '0;
      for (int copy = NumCopies - 1; copy >= 0; copy--) begin
        if (!part_bad[copy][part]) begin
          pick = NumCopies'(1) << copy;
        end
      end
      any_good = pick != '0;
      if (!any_good) begin
        pick[0] = 1'b1;
      end
    end

    always_comb begin
      picked_data   = '0;
      picked_parity = 1'b0;
      picked_value  = '0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        picked_data |= buffer_data[copy][PartLsb+:PartSize] & {PartSize{pick[copy]}};
        picked_parity |= pick[copy] && buffer_parity[copy][part];
        picked_value |= target_value[copy] & {ColumnBits{pick[copy]}};
      end
    end

    // TARGET BITS
    // The target bits of the picked copy are swapped for the source copy's,
    // with a parity flip per swapped bit that differs.
    assign value_fix = (picked_value ^ source_value) & {ColumnBits{target_parts[part]}};

    for (genvar index = 0; index < PartSize; index++) begin : gen_fix
      assign data_fix[index] = target_bits[PartLsb+index] && value_fix[(PartLsb+index)%ColumnBits];
    end

    // A bit copied from a source part bad in every copy is flagged as in the
    // single-lane build.
    assign poison = source_lost && target_parts[part] && any_good;

    for (genvar copy = 0; copy < NumCopies; copy++) begin : gen_copy
      logic own;

      assign own = keep_own && !any_good;
      assign write_data[copy][PartLsb+:PartSize] = own ? buffer_data[copy][PartLsb+:PartSize] :
          (picked_data ^ data_fix);
      assign write_parity[copy][part] = own ? buffer_parity[copy][part] :
          (picked_parity ^ poison ^ (^(target_code[part] & value_fix)));
    end
  end

endmodule
