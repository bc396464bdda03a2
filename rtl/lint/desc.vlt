`verilator_config

// The register slave decodes whole 32-bit words and ignores the protection
// type, as the register map specifies.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_regs.sv" -match "*'s_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_regs.sv" -match "*'s_axil_arprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_regs.sv" -match "*'offset'[1:0]*"

// A descriptor beat is viewed through the struct of each descriptor type,
// and each view or field check reads only the fields of its own type.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_desc_run.sv" -match "*'entry_msg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_desc_run.sv" -match "*'entry_cont'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_desc_check.sv" -match "*function variable*'d'*"

// ERR_LOG has no offset field. The offset of a faulting descriptor reaches
// the host only through the completion record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_ctl_if.sv" -match "*'err_index'*"

// The C++ model renames the control interface's abort, which is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/if/gw_ctl_if.sv" -match "*'abort'*"

// Both ring bases are 32-byte aligned and gw_regs holds their low five bits
// at zero, so gw_desc adds slot offsets to bits 47:5 only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_ctl_if.sv" -match "*'dring_base'[4:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gw_ctl_if.sv" -match "*'cring_base'[4:0]*"

// Status codes fit in three bits and malformed reasons in five, so the error
// record keeps only those bits of the check pass's fault.
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_desc.sv" -match "*'check_status'[7:3]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gw_desc.sv" -match "*'check_reason'[7:5]*"
