Nazca-MCD
=========

Nazca-MCD is a 16-carrier PSK demodulator for a satellite gateway modem. It takes one 900 MSps complex input
over AXI4-Stream, demodulates BPSK, QPSK, OQPSK and 8PSK carriers at 250 ksym/s to 50 Msym/s each and
360 Msym/s in aggregate, and writes 6-bit LLRs and frame records through an AXI4 master into per-carrier
rings. It is configured over APB4.

.. toctree::
   :maxdepth: 2

   architecture
   interface
   spec/ingest
   spec/tuner
   spec/buffer
   spec/scheduler
   spec/context
   spec/engine
   spec/engine_eq
   spec/engine_carrier
   spec/engine_frame
   spec/dma
   spec/registers
   spec/primitives
   implementation
   verification
   design_review
