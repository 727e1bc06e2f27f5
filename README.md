# Humidity-TM

Humidity-TM is the shared-buffer traffic manager of a multi-host 2x100GbE NIC.
It serves 4 PCIe hosts, 256 SR-IOV virtual functions plus 4 physical functions
and 8 traffic classes, with a 4 MiB receive and a 1 MiB transmit cell buffer,
per-function buffer quotas, lossless classes and weighted fair queuing onto
every host link and network port. A small build serves a single-port adapter
with 2 hosts, 32 VFs and 4 classes.

## Block diagram

```text
(block diagram to be added)
```

## Build and test

The tools expected on the machine are Verilator 5, slang, Yosys with
`read_slang`, Verible and the OpenROAD flow scripts (`FLOW_HOME`) for the ASAP7
macro libraries. The Python environment is made in `.venv` with

```sh
make venv
```

and CI runs

```sh
make lint test elab
make mutants
```

where `make mutants` runs only once the mutant table has rows. `bash .ci/run`
does all of this on a clean clone. The targets are described in the build flow
note (*Build flow*, section Targets).

## Known issues

- `make lint` fails while top-level inputs of units that are not built yet
  are unused.
- The macro view of the 1R1W RAM assumes that the ASAP7 register file returns
  the old word when one address is read and written in the same cycle. Its
  library does not state this.
