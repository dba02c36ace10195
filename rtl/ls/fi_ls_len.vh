// bit lengths in two steps: the length within each byte, then the highest byte that is not
// zero, so that no stage holds a 48-deep priority chain

function automatic [23:0] byte_lengths;
  input [47:0] value;
  integer c;
  integer b;
  begin
    for (c = 0; c < 6; c = c + 1) begin
      byte_lengths[4*c+:4] = 4'd0;
      for (b = 0; b < 8; b = b + 1) begin
        if (value[8*c+b]) begin
          byte_lengths[4*c+:4] = b[3:0] + 4'd1;
        end
      end
    end
  end
endfunction

function automatic [5:0] join_lengths;
  input [23:0] lengths;
  integer c;
  begin
    join_lengths = 6'd0;
    for (c = 0; c < 6; c = c + 1) begin
      if (lengths[4*c+:4] != 4'd0) begin
        join_lengths = {c[2:0], 3'b000} + {2'b00, lengths[4*c+:4]};
      end
    end
  end
endfunction
