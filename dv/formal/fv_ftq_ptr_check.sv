// FTQ pointer discipline of one thread

module fv_ftq_ptr_check #(
  parameter int unsigned Depth = 16,
  localparam int unsigned IdxW = $clog2(Depth),
  localparam int unsigned PtrW = IdxW + 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [PtrW-1:0]  retire_ptr_i,
  input logic [PtrW-1:0]  alloc_ptr_i,
  input logic [PtrW-1:0]  fetch_ptr_i,
  input logic             open_i,
  input logic             wait_i,
  input logic             release_i,
  input logic [Depth-1:0] valid_i,
  input logic [Depth-1:0] known_i,
  input logic             write_i,
  input logic [IdxW-1:0]  write_index_i,
  input logic             retire_i,
  input logic [IdxW-1:0]  retire_index_i
);

  logic [PtrW-1:0] count;
  logic [PtrW-1:0] pred_ptr;
  logic [PtrW-1:0] fetch_dist;
  logic [PtrW-1:0] pred_dist;
  logic [IdxW-1:0] retire_idx;
  logic [IdxW-1:0] pred_idx;
  logic [Depth-1:0] in_queue;

  // Measure pointers from the retire pointer
  // An open restart entry sits below the allocation pointer and is the one the
  // next prediction writes.
  assign count = alloc_ptr_i - retire_ptr_i;
  assign pred_ptr = alloc_ptr_i - PtrW'(open_i);
  assign fetch_dist = fetch_ptr_i - retire_ptr_i;
  assign pred_dist = pred_ptr - retire_ptr_i;
  assign retire_idx = retire_ptr_i[IdxW-1:0];
  assign pred_idx = pred_ptr[IdxW-1:0];

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      in_queue[e] = PtrW'(IdxW'(IdxW'(e) - retire_idx)) < count;
    end
  end

  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= PtrW'(Depth))
  else $error("%0d live entries in a queue of %0d", $sampled(count), Depth);

  a_live_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i == in_queue)
  else $error("live entries %b outside the queue %b", $sampled(valid_i),
              $sampled(in_queue));

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dist <= pred_dist && pred_dist <= count)
  else $error("pointers out of order: fetch %0d, prediction %0d, entries %0d",
              $sampled(fetch_dist), $sampled(pred_dist), $sampled(count));

  // Hold a restart entry open only while it waits for its prediction
  a_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_i || (valid_i[pred_idx] && !known_i[pred_idx] && !wait_i))
  else $error("open restart entry %0d is not live and unpredicted", $sampled(pred_idx));

  a_wait_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wait_i || (count == PtrW'(Depth) && !open_i))
  else $error("restart held with %0d live entries", $sampled(count));

  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_i || (count == PtrW'(Depth - 1) && !open_i && !wait_i))
  else $error("restart released with %0d live entries", $sampled(count));

  a_known_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (known_i & ~valid_i) == '0)
  else $error("free entries %b marked known", $sampled(known_i & ~valid_i));

  a_retire_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_i || (count != '0 && valid_i[retire_idx] && retire_index_i == retire_idx))
  else $error("retirement of entry %0d, oldest live is %0d", $sampled(retire_index_i),
              $sampled(retire_idx));

  a_write_free_at_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write_i && !valid_i[write_index_i]) || write_index_i == pred_idx)
  else $error("prediction written to free entry %0d, pointer at %0d",
              $sampled(write_index_i), $sampled(pred_idx));

  a_write_at_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_i || write_index_i == pred_idx)
  else $error("prediction written to entry %0d, pointer at %0d",
              $sampled(write_index_i), $sampled(pred_idx));

endmodule
