# Jinghu-RDC

Jinghu-RDC is the digital back end of an iterative-detection hard-disk read channel, written in SystemVerilog. It serves 4 KiB sectors under a rate-0.957 quasi-cyclic LDPC code (35,328, 33,792) nested inside a Reed-Solomon code over GF(2^12). One RTL source gives two builds: the large build takes eight ADC samples a clock and the small build four, both at about 320 MHz.

```
                 APB4 --> jh_regs --> parameter sets, statistics, irq
  descriptors, gates --> jh_recov --> status to the formatter
    AXI-S write data --> jh_wenc --> NRZ write bits
                 ADC --> jh_fe --> jh_vit --> early decisions --> jh_tr --> PI code
                           |          |  decisions, LDPC syndrome     | sync, bit index
                           v          v                               v
                         jh_sbuf  (slots, LLR contexts, entries) <-- jh_isched (owners, budget, order)
                           ^   ^                ^
                      jh_siso  jh_ldpc       jh_rsdec --> AXI-S read data, status record
```

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the design, one module per file, with the file list `rtl/jh_rdc.f` |
| dv/ | testbenches (`dv/tb/`), the Python reference model (`dv/model/`) and the pytest suite (`dv/tests/`) |
| doc/ | the specification (`doc/interface.rst`) and the design review table |
| syn/ | elaboration checks and the synthesis and layout set-up |
| scripts/ | the LDPC code generator and the mutation script |
| sw/ | the C register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Python 3.11 with NumPy, SciPy, reedsolo, galois and pytest.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets |
| `make test` | the self-checking unit and top-level tests (pytest) |
| `make mutants` | the enabled rows of the mutant table, each against its test |

The test command is `make lint elab test`. CI runs `bash .ci/run`, which installs the Python packages and runs the same targets.

## Status

The block is under construction. The list below says what runs today.

## Known issues

| Item | Reason |
| --- | --- |
