==============================================================================
Willemite-HiZ Documentation
==============================================================================

Willemite-HiZ is a GPU depth and stencil back end with hierarchical-Z culling
on 8x8 tiles, early and late per-sample testing and error containment per
tile. Its documents are listed in the following table. The register header for
software is ``include/wz_regs.h``.

=====================================================  ==========================================
Document                                               Content
=====================================================  ==========================================
`Interface Specification <interface.rst>`_             Ports, packets, arithmetic, memory layout,
                                                       registers, errors and ordering outcomes
`Microarchitecture <microarchitecture.rst>`_           Units, pipeline, storage and budgets
`Design Review <design_review.rst>`_                   Review findings, fixes and covering tests
=====================================================  ==========================================
