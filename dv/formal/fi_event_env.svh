  // reset in the first cycle
  logic first = 1'b1;
  logic live = 1'b0;

  always @(posedge aclk) begin
    first <= 1'b0;
    live  <= aresetn && !flush;
  end

  always @(*) begin
    if (first) assume (!aresetn);
  end

  // The event source of fi_loops holds one event at a time. An event is started in a cycle
  // that shows room and is announced two or more cycles later, or is dropped by a
  // placement or stop (abort).
  logic       computing;
  logic [1:0] age;
  logic       start;

  assign start = want_event && !computing && events_room && aresetn && !flush;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      computing <= 1'b0;
      age       <= '0;
    end else if (start) begin
      computing <= 1'b1;
      age       <= '0;
    end else if (computing && (tl_valid || abort)) begin
      computing <= 1'b0;
    end else if (computing && age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  always @(*) begin
    assume (!tl_valid || (computing && age != 2'd0));
  end
