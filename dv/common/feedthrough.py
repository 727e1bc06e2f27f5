"""Check that no output of a unit follows an input in the same cycle."""

from cocotb.triggers import Timer


def read(dut, names):
    return {name: str(getattr(dut, name).value) for name in names}


async def probe(dut, inputs, outputs, rng):
    """Called after the inputs of a cycle are driven and before its rising edge. The
    outputs are read, every input is driven to random values and the outputs are read
    again, and then the inputs get back the values of the cycle. Returns the outputs
    that changed."""
    await Timer(1, unit="ns")
    before = read(dut, outputs)
    kept = {name: getattr(dut, name).value for name in inputs}
    for name in inputs:
        signal = getattr(dut, name)
        signal.value = rng.getrandbits(len(signal))
    await Timer(1, unit="ns")
    after = read(dut, outputs)
    for name, value in kept.items():
        getattr(dut, name).value = value
    await Timer(1, unit="ns")
    return sorted(name for name in outputs if before[name] != after[name])
