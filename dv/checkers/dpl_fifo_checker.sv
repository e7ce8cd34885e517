// FIFO checker

module dpl_fifo_checker #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               aclk,
    input logic               aresetn,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               full,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Keep a copy of the contents
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] head;
  int unsigned held;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(push_data);
      end
    end
  end

  always_comb begin
    held = model.size();
    head = (model.size() != 0) ? model[0] : '0;
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Flow control
  assert_no_overflow :
  assert property (push |-> !full)
  else $error("%m: push while full");

  assert_no_underflow :
  assert property (pop |-> !empty)
  else $error("%m: pop while empty");

  assert_count_bound :
  assert property (count <= COUNT_W'(DEPTH))
  else $error("%m: count %0d above depth", count);

  assert_count_model :
  assert property (int'(count) == held)
  else $error("%m: count %0d, %0d words held", count, held);

  assert_empty_zero :
  assert property (count == '0 |-> empty)
  else $error("%m: data shown with nothing held");

  // Order and content
  assert_order :
  assert property (pop |-> pop_data == head)
  else $error("%m: popped data out of order");

  // Words held reach the output within four cycles
  assert_fall_through :
  assert property (count != '0 |-> ##[0:4] !empty)
  else $error("%m: held word not shown");

endmodule

bind dpl_fifo dpl_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);
