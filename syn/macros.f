+define+TPZ_MACROS
${TPZ_ROOT}/syn/macros/fakeram7_128x64.v
${TPZ_ROOT}/syn/macros/fakeram7_2048x39.v
${TPZ_ROOT}/syn/macros/fakeram7_256x256.v
${TPZ_ROOT}/syn/macros/fakeram7_256x32.v
${TPZ_ROOT}/syn/macros/fakeram7_256x34.v
${TPZ_ROOT}/syn/macros/fakeram7_64x21.v
${TPZ_ROOT}/syn/macros/fakeram7_64x25.v
${TPZ_ROOT}/syn/macros/fakeram7_64x256.v
${TPZ_ROOT}/syn/macros/fakeram7_64x28.v
${TPZ_ROOT}/syn/macros/fakeregfile_32x46.v
${TPZ_ROOT}/syn/macros/fakeregfile_64x64.v
