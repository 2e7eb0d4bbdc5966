module vgd_atc_array #(
    parameter int unsigned ENTRY_W = 128
) (
    input  logic                                      clk,
    input  logic                                      read,
    input  logic                                      write,
    input  logic [   vgd_pkg::WAY_W-1:0]              write_way,
    input  logic [   vgd_pkg::SET_W-1:0]              set,
    input  logic [          ENTRY_W-1:0]              write_entry,
    output logic [vgd_pkg::ATC_WAYS-1:0][ENTRY_W-1:0] read_row
);
  import vgd_pkg::*;

  // one bank per way, so a fill writes one entry without a read-modify-write
  for (genvar way = 0; way < ATC_WAYS; way++) begin : g_bank
    logic bank_write;

    assign bank_write = write && (write_way == WAY_W'(way));

    vgd_ram_1p #(
        .DEPTH(ATC_SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk(clk),
        .enable(read || bank_write),
        .write(bank_write),
        .addr(set),
        .write_data(write_entry),
        .read_data(read_row[way])
    );
  end
endmodule
