=====================================
dovetail-fir: documents of every block
=====================================

The repository holds a family of blocks for the digital front end behind sigma-delta and SAR
converters. Each block is usable alone and has a specification (what it does, cycle by cycle),
an integration guide (how to choose its parameters from an integrator's figures) and a test
plan (what its tests check). The shared cells have one specification for all three.

==========================================  ==========================================================
block                                       documents
==========================================  ==========================================================
shared cells (``dsp_reset_sync``,           `specification <common/spec.rst>`_
``dsp_skid_buf``, ``dsp_axil_slave``)
FIR filter core (``fir``)                   `specification <fir/spec.rst>`_,
                                            `integration guide <fir/integration.rst>`_,
                                            `test plan <fir/testplan.rst>`_,
                                            `formal proofs <fir/formal.rst>`_
offset and gain correction (``ogc``)        `specification <ogc/spec.rst>`_,
                                            `integration guide <ogc/integration.rst>`_,
                                            `test plan <ogc/testplan.rst>`_
==========================================  ==========================================================
