Galago-HA
=========

Galago-HA is a directory home agent for a 16-requester coherent mesh, with an inclusive snoop filter, ordered same-line chains, MOESI with owner-to-requester forwarding, an AXI4 memory master and an APB4 register interface.

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   design_review
   protocol_models
   mutants
   formal
   verification
