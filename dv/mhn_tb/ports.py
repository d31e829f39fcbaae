def _axi(prefix, id_width, data_width, master):
    out, inp = ("out", "in") if master else ("in", "out")
    ports = []
    for channel in ("aw", "ar"):
        ports += [
            (f"{prefix}_{channel}id", id_width, out),
            (f"{prefix}_{channel}addr", 48, out),
            (f"{prefix}_{channel}len", 8, out),
            (f"{prefix}_{channel}size", 3, out),
            (f"{prefix}_{channel}burst", 2, out),
            (f"{prefix}_{channel}lock", 1, out),
            (f"{prefix}_{channel}cache", 4, out),
            (f"{prefix}_{channel}prot", 3, out),
            (f"{prefix}_{channel}valid", 1, out),
            (f"{prefix}_{channel}ready", 1, inp),
        ]
    ports += [
        (f"{prefix}_wdata", data_width, out),
        (f"{prefix}_wstrb", data_width // 8, out),
        (f"{prefix}_wlast", 1, out),
        (f"{prefix}_wvalid", 1, out),
        (f"{prefix}_wready", 1, inp),
        (f"{prefix}_bid", id_width, inp),
        (f"{prefix}_bresp", 2, inp),
        (f"{prefix}_bvalid", 1, inp),
        (f"{prefix}_bready", 1, out),
        (f"{prefix}_rid", id_width, inp),
        (f"{prefix}_rdata", data_width, inp),
        (f"{prefix}_rresp", 2, inp),
        (f"{prefix}_rlast", 1, inp),
        (f"{prefix}_rvalid", 1, inp),
        (f"{prefix}_rready", 1, out),
    ]
    return ports


def _rsp_in_lane(lane):
    return [
        (f"rsp_in{lane}_valid", 1, "in"),
        (f"rsp_in{lane}_opcode", 3, "in"),
        (f"rsp_in{lane}_src", 4, "in"),
        (f"rsp_in{lane}_txn_id", 8, "in"),
    ]


# (name, width, direction) as seen from the slice
TOP_PORTS = [
    ("clk", 1, "in"),
    ("rst_n", 1, "in"),
    ("strap_slice_id", 2, "in"),
    ("irq", 1, "out"),
    ("req_valid", 1, "in"),
    ("req_ready", 1, "out"),
    ("req_opcode", 4, "in"),
    ("req_src", 4, "in"),
    ("req_txn_id", 8, "in"),
    ("req_addr", 48, "in"),
    ("req_credited", 1, "in"),
    ("req_amo_op", 4, "in"),
    ("req_amo_size", 1, "in"),
    ("req_operand", 128, "in"),
    ("snp_valid", 1, "out"),
    ("snp_ready", 1, "in"),
    ("snp_opcode", 2, "out"),
    ("snp_targets", 16, "out"),
    ("snp_txn_id", 8, "out"),
    ("snp_addr", 48, "out"),
    ("snp_fwd_home", 1, "out"),
    ("snp_fwd_cluster", 4, "out"),
    ("snp_fwd_txn_id", 8, "out"),
    ("rsp_in_ready", 1, "out"),
    *_rsp_in_lane(0),
    *_rsp_in_lane(1),
    ("dat_in_valid", 1, "in"),
    ("dat_in_ready", 1, "out"),
    ("dat_in_src", 4, "in"),
    ("dat_in_txn_id", 8, "in"),
    ("dat_in_data", 512, "in"),
    ("rsp_out_valid", 1, "out"),
    ("rsp_out_ready", 1, "in"),
    ("rsp_out_opcode", 3, "out"),
    ("rsp_out_dst", 4, "out"),
    ("rsp_out_txn_id", 8, "out"),
    ("rsp_out_home_txn_id", 8, "out"),
    ("rsp_out_inv_valid", 1, "out"),
    ("rsp_out_inv_txn_id", 8, "out"),
    ("dat_out_valid", 1, "out"),
    ("dat_out_ready", 1, "in"),
    ("dat_out_opcode", 2, "out"),
    ("dat_out_dst", 4, "out"),
    ("dat_out_txn_id", 8, "out"),
    ("dat_out_home_txn_id", 8, "out"),
    ("dat_out_data", 512, "out"),
    ("dat_out_error", 1, "out"),
    *_axi("m_axi", 5, 512, master=True),
    *_axi("s_axi", 8, 128, master=False),
    ("apb_psel", 1, "in"),
    ("apb_penable", 1, "in"),
    ("apb_pwrite", 1, "in"),
    ("apb_paddr", 16, "in"),
    ("apb_pwdata", 32, "in"),
    ("apb_pstrb", 4, "in"),
    ("apb_pprot", 3, "in"),
    ("apb_prdata", 32, "out"),
    ("apb_pready", 1, "out"),
    ("apb_pslverr", 1, "out"),
]

OUTPUTS = [name for name, _, direction in TOP_PORTS if direction == "out"]
INPUTS = [name for name, _, direction in TOP_PORTS if direction == "in"]
