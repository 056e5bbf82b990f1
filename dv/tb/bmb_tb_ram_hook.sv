// Fault access to the fakeram7_128x64 macro models for the top-level tests

package bmb_tb_ram_pkg;
  typedef enum int {
    RamFlip,
    RamStick,
    RamRelease,
    RamPeek,
    RamPoke
  } ram_op_e;

  typedef struct {
    string path;
    ram_op_e op;
    int row;
    int bit_index;
    logic [63:0] value;
  } ram_req_t;

  // Every bound macro adds its hierarchical path here at time 0
  string paths[$];
  ram_req_t requests[$];
  logic [63:0] result;
  int unsigned served;
  event request;

  function automatic bit known(string path);
    foreach (paths[index]) if (paths[index] == path) return 1'b1;
    return 1'b0;
  endfunction

  // The macro's hook serves the request in the same time step. It returns the stored word
  // of the row after the operation, read past any stuck address bit.
  task automatic access(string path, ram_op_e op, int row, int bit_index, logic [63:0] value,
                        output logic [63:0] word);
    int unsigned served_then = served;
    ram_req_t item;
    word = '0;
    if (!known(path)) begin
      $display("TB ERROR: no macro model at %s", path);
      return;
    end
    item.path = path;
    item.op = op;
    item.row = row;
    item.bit_index = bit_index;
    item.value = value;
    requests.push_back(item);
    ->request;
    wait (served != served_then);
    word = result;
  endtask
endpackage

// Bound into every fakeram7_128x64. Requests go through the package queue to this module's
// own process, because a class method here cannot call up into the macro in our simulator.
module bmb_tb_ram_hook;
  import bmb_tb_ram_pkg::*;

  string path;

  initial begin
    path = $sformatf("%m");
    paths.push_back(path);
  end

  function automatic void serve(ram_req_t item);
    case (item.op)
      RamFlip: fakeram7_128x64.flip_bit(item.row, item.bit_index);
      RamStick: fakeram7_128x64.stick_addr(item.bit_index, item.value[0]);
      RamRelease: fakeram7_128x64.clear_faults();
      RamPoke: fakeram7_128x64.poke(item.row, item.value);
      default: ;
    endcase
    result = fakeram7_128x64.peek(item.row);
  endfunction

  always @(request) begin
    if (requests.size() > 0 && requests[0].path == path) begin
      serve(requests.pop_front());
      served++;
    end
  end
endmodule
