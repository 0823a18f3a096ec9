// Formal harness for the descriptor slots

module sw_formal_descriptor_store #(
    parameter int unsigned NumChannels = 2,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        allocate_i,
    input logic                [ChannelIndexWidth-1:0] allocate_channel_i,
    input logic                                        write_i,
    input logic                [ChannelIndexWidth-1:0] write_channel_i,
    input logic                                        write_slot_i,
    input sw_pkg::descriptor_t                         write_data_i,
    input logic                                        read_i,
    input logic                [ChannelIndexWidth-1:0] read_channel_i,
    input logic                                        read_slot_i,
    input logic                                        release_i,
    input logic                [ChannelIndexWidth-1:0] release_channel_i,
    input logic                                        release_slot_i
);

  logic started = 1'b0;
  logic [NumChannels-1:0] free;
  logic [NumChannels-1:0] next_slot;
  sw_pkg::descriptor_t read_data;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    assume (32'(allocate_channel_i) < NumChannels);
    assume (32'(release_channel_i) < NumChannels);
  end

  sw_descriptor_store #(
      .NumChannels(NumChannels)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .free_o            (free),
      .next_slot_o       (next_slot),
      .allocate_i        (allocate_i),
      .allocate_channel_i(allocate_channel_i),
      .write_i           (write_i),
      .write_channel_i   (write_channel_i),
      .write_slot_i      (write_slot_i),
      .write_data_i      (write_data_i),
      .read_i            (read_i),
      .read_channel_i    (read_channel_i),
      .read_slot_i       (read_slot_i),
      .read_data_o       (read_data),
      .release_i         (release_i),
      .release_channel_i (release_channel_i),
      .release_slot_i    (release_slot_i)
  );

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    logic allocate_here;
    logic release_here;
    logic [1:0] used;

    // Slot owners as the environment sees them
    logic [1:0] taken;
    logic oldest;

    assign allocate_here = allocate_i && (allocate_channel_i == ChannelIndexWidth'(ch));
    assign release_here = release_i && (release_channel_i == ChannelIndexWidth'(ch));

    assign used = u_store.used[ch];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        taken  <= '0;
        oldest <= 1'b0;
      end else begin
        if (release_here) begin
          taken[release_slot_i] <= 1'b0;
          oldest <= !oldest;
        end
        if (allocate_here) begin
          taken[next_slot[ch]] <= 1'b1;
        end
      end
    end

    // Frame sync allocates only a free channel, and slots come back oldest first because a
    // channel's reports leave in burst order. The slot checker asserts both in simulation.
    always_comb begin
      if (rst_ni && allocate_here) begin
        assume (free[ch]);
      end
      if (rst_ni && release_here) begin
        assume (taken[release_slot_i] && release_slot_i == oldest);
      end
    end

    a_single_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !allocate_here || !taken[next_slot[ch]]);
    a_free_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free[ch] == !(&taken));
    a_used_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used == taken);

    // Reachability, a slot taken again after the pointer has wrapped
    c_reuse :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        allocate_here && next_slot[ch] == 1'b0 && taken == 2'b10);
  end

endmodule
